# Static timing of a synthesized netlist

foreach name {BLH_BUILD BLH_CORNER BLH_NETLIST BLH_LIBS BLH_SDC BLH_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "sta: $name is not set"
    exit 1
  }
}
set build $::env(BLH_BUILD)
set corner $::env(BLH_CORNER)
set out_dir $::env(BLH_OUT)
set top blh_lbist
if {[info exists ::env(BLH_TOP)] && $::env(BLH_TOP) ne ""} {
  set top $::env(BLH_TOP)
}
file mkdir $out_dir

# Read the libraries, the netlist and the constraints
puts "sta: $build build, $top, $corner corner"
foreach lib $::env(BLH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BLH_NETLIST)
link_design $top
read_sdc $::env(BLH_SDC)

# Time data pins only. Before placement every reset net is one unbuffered
# driver on thousands of pins, so its slew would swamp the logic that reads
# the same flop. Disable the launch arc of each flop that drives a reset, and
# leave recovery and removal to the timing after the reset trees are buffered.
set sta_recovery_removal_checks_enabled 0
set reset_pins [concat [get_pins -hierarchical */RESETN] [get_pins -hierarchical */SETN]]
set reset_drivers {}
foreach pin [get_fanin -to $reset_pins -startpoints_only -flat] {
  set name [get_full_name $pin]
  if {[string match {*/RESETN} $name] || [string match {*/SETN} $name] || [string first / $name] < 0} {
    continue
  }
  set_disable_timing -from [get_property $pin lib_pin_name] [get_cells -of_objects $pin]
  lappend reset_drivers $name
}
puts "sta: [llength $reset_pins] reset pins, launch untimed at [join $reset_drivers {, }]"

# List unclocked registers, unconstrained endpoints and loops in the log
check_setup -verbose

set path_limit 100000

# Name the unit under the top level that holds a cell. Units that synthesis
# flattened keep their instance path as a dotted prefix.
proc unit_of {name} {
  set top [lindex [split $name /] 0]
  if {$top eq $name} {
    set parts [split $name .]
    if {[llength $parts] < 2} {
      return "(top)"
    }
  }
  set parts [split $top .]
  if {[string index $top 0] in {$ _ \\}} {
    return "(top)"
  }
  if {[string match {g_*} [lindex $parts 0]] && [llength $parts] > 1} {
    return [join [lrange $parts 0 1] .]
  }
  return [lindex $parts 0]
}

# Return the worst slack over every path group
proc worst_slack {delay} {
  set worst INF
  foreach path [find_timing_paths -path_delay $delay -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "INF" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq "INF"} {
    return INF
  }
  return [format %.1f $worst]
}

# Write the failing endpoints of one check, one line each
proc write_failing {channel delay} {
  global path_limit
  set paths [find_timing_paths -path_delay $delay -group_path_count $path_limit \
               -endpoint_path_count 1 -slack_max -0.0001 -sort_by_slack]
  foreach path $paths {
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $channel [format "%.1f %s %s" $slack $start $end]
  }
  return [llength $paths]
}

# Summarize worst slack, failing endpoints and cells per unit
set summary_file [file join $out_dir summary_$corner.rpt]
set channel [open $summary_file w]
puts $channel "build $build"
puts $channel "corner $corner"
puts $channel "\[worst\]"
puts $channel "setup [worst_slack max]"
puts $channel "hold [worst_slack min]"

puts $channel "\[setup_failing\]"
set setup_count [write_failing $channel max]
puts $channel "\[hold_failing\]"
set hold_count [write_failing $channel min]

# Count leaf cells under each instance of the top level
puts $channel "\[cells\]"
array set unit_cells {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  if {[info exists unit_cells($unit)]} {
    incr unit_cells($unit)
  } else {
    set unit_cells($unit) 1
  }
}
foreach unit [lsort [array names unit_cells]] {
  puts $channel "$unit $unit_cells($unit)"
}
puts $channel "\[end\]"
close $channel
puts "sta: $setup_count failing setup and $hold_count failing hold endpoints"

# Keep the worst paths in full for reading
set paths_file [file join $out_dir paths_$corner.rpt]
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $paths_file
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 >> $paths_file
puts "sta: wrote $summary_file and $paths_file"
exit 0
