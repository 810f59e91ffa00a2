dv/nhr/checkers/cal_nhr_hash_chk.sv
dv/nhr/checkers/cal_nhr_hash_bind.sv
