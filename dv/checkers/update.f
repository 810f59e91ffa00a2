dv/checkers/cal_update_chk.sv
dv/checkers/cal_update_bind.sv
