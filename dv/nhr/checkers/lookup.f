dv/nhr/checkers/cal_nhr_lookup_chk.sv
dv/nhr/checkers/cal_nhr_pipe_chk.sv
dv/nhr/checkers/cal_nhr_replica_chk.sv
dv/nhr/checkers/cal_nhr_lookup_bind.sv
