dv/nhr/checkers/cal_nhr_ingress_chk.sv
dv/nhr/checkers/cal_nhr_ingress_bind.sv
