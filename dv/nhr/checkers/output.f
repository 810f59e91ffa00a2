dv/nhr/checkers/cal_nhr_output_chk.sv
dv/nhr/checkers/cal_nhr_output_bind.sv
