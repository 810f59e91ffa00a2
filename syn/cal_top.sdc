# CLOCK
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are given against a virtual copy of the clock. Our neighbours
# take their clock from the same balanced tree, so their registers switch
# when ours do, not when the edge enters the clk pin. Layout gives the virtual
# clock the arrival at our registers as source latency once the tree is built,
# and before that both clocks are ideal and the same.
create_clock -name clk_io -period $clock_period

# Setup uncertainty covers jitter and the margin that layout loses against
# the synthesis estimate. Skew is left to the propagated clock after the tree.
set_clock_uncertainty -setup [expr {0.05 * $clock_period}] [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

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

set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io $data_outputs
set_output_delay -min $output_min -clock clk_io $data_outputs

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
