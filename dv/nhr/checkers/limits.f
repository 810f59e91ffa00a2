dv/nhr/checkers/cal_nhr_limits_chk.sv
dv/nhr/checkers/cal_nhr_limits_bind.sv
