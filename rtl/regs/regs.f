rtl/regs/cal_regs_pkg.sv
rtl/regs/cal_axil_slave.sv
rtl/regs/cal_cmd_words.sv
rtl/regs/cal_regs.sv
