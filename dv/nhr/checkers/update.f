dv/nhr/checkers/cal_nhr_update_chk.sv
dv/nhr/checkers/cal_nhr_update_bind.sv
