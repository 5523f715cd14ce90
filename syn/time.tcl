# =============================================================================
# time.tcl : pre-placement timing of a synthesized block
# =============================================================================
#
# Run by openroad on the flow's 1_synth.odb. KIN_LIBS, KIN_ODB, KIN_SDC and
# KIN_REPORT come from the Makefile.

foreach lib $::env(KIN_LIBS) {
  read_liberty $lib
}
read_db $::env(KIN_ODB)
read_sdc $::env(KIN_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Data pins only
# Reset fans out to every control register and is buffered as a tree at
# placement, so its unbuffered net would hide the data paths here.
foreach port {i_rst_n} {
  if { [llength [get_ports -quiet $port]] > 0 } {
    set_false_path -from [get_ports $port]
  }
}

# Fanout buffering
# Synthesis leaves register outputs unbuffered, and a flop driving a few
# hundred pins would read as nanoseconds. The pre-placement repair buffers
# those nets for slew and capacitance without moving or resizing logic.
repair_design -pre_placement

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
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set failing [sta::endpoint_violation_count max]
puts $report "summary cells [llength [[ord::get_db_block] getInsts]] macros $macros\
 area [format %.0f $area] wns [format %.0f $wns] tns [format %.0f $tns]\
 failing_endpoints $failing"
close $report

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout cap slew} -digits 0 >> $::env(KIN_REPORT)
