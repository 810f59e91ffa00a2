# CLOCK
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are given against a virtual copy of the clock, as in the
# engine. The engine, the traffic manager, the link monitors and the AXI
# interconnect take their clock from the same balanced tree, so their
# registers switch when ours do. Layout gives clk_io the arrival at our
# registers as source latency once the tree is built.
create_clock -name clk_io -period $clock_period

# Setup uncertainty covers jitter and the margin that layout loses against
# the synthesis estimate. Skew is left to the propagated clock after the tree.
set_clock_uncertainty -setup [expr {0.05 * $clock_period}] [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# PORT BUDGET
# Every neighbour launches our inputs from a flop and captures our outputs in
# a flop. At the slow corner their clock-to-output and wiring take 30% of the
# period before our inputs, and their wiring and setup take 30% after our
# outputs. At the fast corner an input may change 20 ps after the edge, and a
# capturing flop needs 10 ps of hold with no wire.
set io_share 0.30
set input_max [expr {$io_share * $clock_period}]
set input_min 20
set output_max [expr {$io_share * $clock_period}]
set output_min -10

# The engine drives in_* and takes in_ready, the traffic manager takes out_*
# and drives out_ready, the link monitors drive prot_*, and the interconnect
# sits on s_axi_*. The bus prefixes hold both directions, so each group is
# split by direction.
set data_inputs [get_ports -filter "direction == input" {rst in_* out_* prot_* s_axi_*}]
set data_outputs [get_ports -filter "direction == output" {in_* out_* s_axi_* irq}]

set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io $data_outputs
set_output_delay -min $output_min -clock clk_io $data_outputs

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
