# Port delays of the SDC are given against the virtual clock clk_io. From the
# clock tree on, its source latency follows the arrival of clk at the
# registers, in every later step and in each SDC that the flow writes.
align_virtual_clocks -follow
