dv/nhr/checkers/cal_nhr_formal_props_chk.sv
dv/nhr/checkers/cal_nhr_formal_props_bind.sv
