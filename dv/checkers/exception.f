dv/checkers/cal_exception_chk.sv
dv/checkers/cal_exception_bind.sv
dv/checkers/cal_punt_queue_chk.sv
dv/checkers/cal_punt_queue_bind.sv
