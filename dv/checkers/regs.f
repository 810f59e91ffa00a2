dv/checkers/cal_regs_chk.sv
dv/checkers/cal_regs_bind.sv
