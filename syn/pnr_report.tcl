# =============================================================================
# pnr_report.tcl : routed block figures at the slow and fast corners
# =============================================================================
#
# Run by openroad on the flow's 6_final.odb with its extracted 6_final.spef.
# KIN_WC_LIBS, KIN_BC_LIBS, KIN_ODB, KIN_SDC, KIN_SPEF and KIN_REPORT come
# from the Makefile.

define_corners WC BC
foreach lib $::env(KIN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(KIN_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(KIN_ODB)
read_sdc $::env(KIN_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(KIN_SPEF)

set block [ord::get_db_block]
set report [open $::env(KIN_REPORT) w]

# Cells and area
# Fillers, decaps and taps are left out, so the utilization is that of the
# logic and macros in the core.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [string match {FILLER*} [$master getName]] || [string match {DECAP*} [$master getName]]
       || [string match {TAPCELL*} [$master getName]] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] \
      * [ord::dbu_to_microns [$master getHeight]] }]
}
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
puts $report "summary cells $cells macros $macros area [format %.0f $area]\
 core [format %.0f $core_area] utilization [format %.1f [expr { 100.0 * $area / $core_area }]]"

# Routed nets
# A signal net with two or more pins must carry a routed wire.
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $report "nets $nets routed $routed"

# Setup and hold per corner
foreach corner {WC BC} {
  set line "corner $corner"
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -corner $corner -$delay]
    set failing [llength [find_timing_paths -path_delay $delay -corner $corner \
        -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
    append line " $check [format %.0f $wns] ${check}_failing $failing"
  }
  puts $report $line
}
close $report

foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -endpoint_path_count 1 \
      -unique_paths_to_endpoint -fields {fanout cap slew} -digits 0 >> $::env(KIN_REPORT)
  }
}
