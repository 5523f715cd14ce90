# =============================================================================
# time.tcl : pre-placement timing of a synthesized block
# =============================================================================
#
# Run by openroad on the flow's 1_synth.odb. KIN_LIBS, KIN_ODB, KIN_SDC and
# KIN_REPORT come from the Makefile. KIN_STAGES optionally names register
# groups whose worst path is listed apart, each group as comma-separated
# patterns of instance names. KIN_CROSS optionally names groups of nets
# between two blocks, each as comma-separated patterns, and the worst path
# through each group is listed with its ends and logic levels.

# Step times in the log
set time_start [clock seconds]
proc progress {step} {
  puts "time.tcl: $step after [expr {[clock seconds] - $::time_start}] s"
}

# The fast corner is timed as well where KIN_BC_LIBS is given
set corners {WC}
if { [info exists ::env(KIN_BC_LIBS)] && [llength $::env(KIN_BC_LIBS)] > 0 } {
  set corners {WC BC}
}
define_corners {*}$corners
foreach lib $::env(KIN_LIBS) {
  read_liberty -corner WC $lib
}
if { "BC" in $corners } {
  foreach lib $::env(KIN_BC_LIBS) {
    read_liberty -corner BC $lib
  }
}
read_db $::env(KIN_ODB)
read_sdc $::env(KIN_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Fanout buffering
# Synthesis leaves register outputs unbuffered, and a flop driving a few
# hundred pins would read as nanoseconds. The pre-placement repair buffers
# those nets for slew and capacitance without moving or resizing logic. The
# reset input's net is buffered in the same way, so reset is timed as an
# ordinary input, with no exception, both as the reset term of every register
# and where it gates a ready output.
progress "design read"
repair_design -pre_placement
progress "buffering done"

set report [open $::env(KIN_REPORT) w]
set macros 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
      * [ord::dbu_to_microns [$master getHeight]] }]
  if { [$master isBlock] } {
    incr macros
  }
}
set wns [worst_slack -corner WC -max]
set tns [total_negative_slack -corner WC -max]
set failing [llength [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max -1e-15]]
puts $report "summary cells [llength [[ord::get_db_block] getInsts]] macros $macros\
 area [format %.0f $area] wns [format %.0f $wns] tns [format %.0f $tns]\
 failing_endpoints $failing"
progress "summary done"
if { "BC" in $corners } {
  puts $report "corner BC setup [format %.0f [worst_slack -corner BC -max]]"
}

progress "corners done"

# Worst path into each register group
if { [info exists ::env(KIN_STAGES)] } {
  foreach stage $::env(KIN_STAGES) {
    set pins {}
    foreach pattern [split $stage ,] {
      set pins [concat $pins [get_pins -quiet "${pattern}/D"]]
    }
    if { [llength $pins] == 0 } {
      puts stderr "time.tcl: no register matches $stage"
      exit 1
    }
    set ends [find_timing_paths -to $pins -path_delay max -group_path_count 1]
    if { [llength $ends] == 0 } {
      puts stderr "time.tcl: no timed path to $stage"
      exit 1
    }
    set worst [lindex $ends 0]
    puts $report "stage $stage arrival [format %.0f [expr {[$worst data_arrival_time] * 1e12}]]\
 slack [format %.0f [expr {[$worst slack] * 1e12}]]"
  }
}
# Worst path through each group of boundary nets, each in a report of its own
if { [info exists ::env(KIN_CROSS)] } {
  set index 0
  foreach cross $::env(KIN_CROSS) {
    set nets {}
    foreach pattern [split $cross ,] {
      set nets [concat $nets [get_nets -quiet $pattern]]
    }
    if { [llength $nets] == 0 } {
      puts stderr "time.tcl: no net matches $cross"
      exit 1
    }
    set file $::env(KIN_REPORT).cross[incr index]
    report_checks -path_delay max -through $nets -group_path_count 1 -fields {fanout cap slew} \
      -digits 0 > $file
    puts $report "cross $cross report $file"
  }
}
close $report
progress "groups done"

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout cap slew} -digits 0 >> $::env(KIN_REPORT)

# Register to register alone, since ports often hold the worst paths above.
# RAM macros count as registers.
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout cap slew} \
  -digits 0 >> $::env(KIN_REPORT)
progress "reports done"
