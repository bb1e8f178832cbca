// Partition capture model

// A partition's response to a capture window. The run model calls capture
// once per capture window, with the state as loaded; the method must leave
// the captured state in place.
virtual class blh_part_capture_model;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;

  // Apply pulses[d] capture pulses of every domain d to state with the test
  // points set by tp_en
  pure virtual function void capture(blh_scan_state state, bit [7:0] tp_en,
                                     int unsigned pulses[DOMAINS], blh_capture_ctx_t ctx);
endclass
