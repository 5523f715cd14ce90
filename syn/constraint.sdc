# =============================================================================
# constraint.sdc : 480 MHz clock and port delays
# =============================================================================

set clock_port      i_clk
set clock_period    2083

# Port budgets as a share of the period. Each block is timed alone, and an
# input is taken to arrive after 30 percent of the cycle and an output to be
# needed 30 percent before its end. The share covers clock-to-output, a few
# gates and the wire between blocks, because block outputs are meant to leave
# from registers. A path with more logic than that on both sides of a boundary
# is only checked when the two blocks are timed together. The minimum delays
# stand for the fastest path of the neighbouring logic and are checked for hold.
set input_share      0.30
set output_share     0.30
set input_delay_max  [expr {round($input_share * $clock_period)}]
set input_delay_min  50
set output_delay_max [expr {round($output_share * $clock_period)}]
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
# Setup margin for clock jitter and skew
set_clock_uncertainty -setup 50 [get_clocks core_clock]

# Port delays start from the clock at one of the block's registers, because
# the neighbouring blocks' registers hang off the same clock tree. Taken from
# the clock port, an input that reaches a register through a few gates fails
# hold by the whole insertion delay of the block's tree once the clock is
# propagated (210 ps in the egress port at 5,839 sinks). While the clock is
# ideal the reference adds nothing.
set reference [lindex [all_registers -clock_pins] 0]
set reference_args {}
if { [llength $reference] > 0 } {
  set reference_args [list -reference_pin $reference]
}

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock core_clock {*}$reference_args $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock {*}$reference_args $data_inputs
set_output_delay -max $output_delay_max -clock core_clock {*}$reference_args [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock {*}$reference_args [all_outputs]
