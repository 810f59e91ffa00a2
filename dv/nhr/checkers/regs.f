dv/nhr/checkers/cal_nhr_regs_chk.sv
dv/nhr/checkers/cal_nhr_regs_bind.sv
