# Elaboration check of one build

set build $::env(BLH_BUILD)
set file_list $::env(BLH_LIST)
set top $::env(BLH_TOP)
set out $::env(BLH_OUT)

# Declare the RAM macros
if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set, so the ASAP7 RAM macros cannot be read"
}
set macro_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach macro {fakeram7_256x256 fakeram7_256x32 fakeram7_64x256} {
  yosys read_liberty -lib $macro_dir/$macro.lib
}

# Read the design as synthesis does
yosys log "Reading $file_list with top $top"
set defines {}
if {[info exists ::env(BLH_DEFINES)]} {
  set defines $::env(BLH_DEFINES)
}
yosys read_slang -D SYNTHESIS {*}$defines --ignore-assertions -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc

# Reject latches
yosys log "Checking for latches"
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} {t:$_DLATCH_*} {t:$_SR_*}

# Reject loops and bad drivers across the flattened design
yosys flatten
yosys log "Checking for loops, undriven and multiply driven nets"
yosys check -assert

# Reject undriven variables, which read_slang ties to x rather than leaving
# them without a driver, so check cannot see them
yosys opt_clean
yosys write_rtlil $out/flat.il
set undriven {}
set netlist [open $out/flat.il r]
while {[gets $netlist line] >= 0} {
  if {[regexp {^  connect .*\d+'[01xz]*x} $line]} {
    lappend undriven [string trim $line]
  }
}
close $netlist
if {[llength $undriven] > 0} {
  foreach line [lrange $undriven 0 19] {
    yosys log "Undriven: $line"
  }
  error "[llength $undriven] connections are tied to x, see $out/flat.il"
}

yosys tee -q -o $out/stat.txt stat
yosys log "Elaboration of the $build build is clean"
