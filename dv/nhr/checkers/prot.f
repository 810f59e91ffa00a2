dv/nhr/checkers/cal_nhr_prot_chk.sv
dv/nhr/checkers/cal_nhr_prot_bind.sv
