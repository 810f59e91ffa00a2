rtl/nhr/regs/cal_nhr_regs_pkg.sv
rtl/nhr/regs/cal_nhr_regs.sv
