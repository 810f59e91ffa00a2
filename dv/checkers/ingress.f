dv/checkers/cal_ingress_chk.sv
dv/checkers/cal_ingress_bind.sv
