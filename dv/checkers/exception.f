dv/checkers/cal_exception_chk.sv
dv/checkers/cal_exception_bind.sv
