# =============================================================================
# constraint.sdc : 480 MHz clock and port delays
# =============================================================================

set clock_port      i_clk
set clock_period    2083

# Port budgets in ps. The maximum delays leave 70 percent of the cycle inside
# the block. The minimum delays stand for the fastest path of the switch-core
# logic at each port and are checked for hold.
set input_delay_max  625
set input_delay_min  50
set output_delay_max 625
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
# Setup margin for clock jitter and skew
set_clock_uncertainty -setup 50 [get_clocks core_clock]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
