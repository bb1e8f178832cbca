// Random draws for the unit testbench packages

  // Draw from an inclusive range
  function automatic int unsigned draw(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction
