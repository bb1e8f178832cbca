# Layout summary per corner and clock

set summary_file $::env(REPORTS_DIR)/6_blh_summary.rpt
set channel [open $summary_file w]
puts $channel "design $::env(DESIGN_NAME)"

# Count cells and area, leaving out fill and tap cells
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER}} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $channel [format "cells %d" $cell_count]
puts $channel [format "macros %d" $macro_count]
puts $channel [format "area %.1f" $cell_area]
puts $channel [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted $unrouted"

# Sum setup and hold slack per corner and closing clock
foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    array unset worst
    array unset total
    array unset endpoints
    foreach path [find_timing_paths -path_delay $delay -scenes $scene \
                    -group_path_count 10000000 -endpoint_path_count 1] {
      set clock [get_name [get_property $path endpoint_clock]]
      set slack [get_property $path slack]
      if {![info exists worst($clock)]} {
        set worst($clock) $slack
        set total($clock) 0.0
        set endpoints($clock) 0
      }
      if {$slack < $worst($clock)} {
        set worst($clock) $slack
      }
      if {$slack < 0} {
        set total($clock) [expr {$total($clock) + $slack}]
      }
      incr endpoints($clock)
    }
    foreach clock [lsort [array names worst]] {
      puts $channel [format "timing %s %s %s %.1f %.1f %d" $scene $clock $check \
                       $worst($clock) $total($clock) $endpoints($clock)]
    }
  }

  # Keep the clock latency of the corner
  report_clock_latency -scenes $scene > $::env(REPORTS_DIR)/6_blh_latency_$scene.rpt

  # Read back the total power of the corner
  set power_file $::env(REPORTS_DIR)/6_blh_power_$scene.rpt
  report_power -scene $scene > $power_file
  set power_channel [open $power_file r]
  set power ""
  foreach line [split [read $power_channel] \n] {
    if {[lindex $line 0] eq "Total"} {
      set power [lindex $line 4]
    }
  }
  close $power_channel
  if {$power eq ""} {
    error "no total power in $power_file"
  }
  puts $channel "power $scene $power"
}
puts $channel "end"
close $channel
puts "Wrote $summary_file"
