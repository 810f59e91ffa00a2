# CLOCK
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# Setup uncertainty covers jitter and the margin that layout loses against
# the synthesis estimate. Skew is left to the propagated clock after the tree.
set_clock_uncertainty -setup [expr {0.05 * $clock_period}] [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT BUDGET
# The receive MACs, the traffic manager and the AXI interconnect launch every
# input from a flop and capture every output in a flop. At the slow corner
# their clock-to-output and wiring take 30% of the period before our inputs,
# and their wiring and setup take 30% after our outputs.
# At the fast corner an input may change 20 ps after the edge (a bare
# clock-to-output), and a capturing flop needs 10 ps of hold with no wire.
set io_share 0.30
set input_max [expr {$io_share * $clock_period}]
set input_min 20
set output_max [expr {$io_share * $clock_period}]
set output_min -10

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
