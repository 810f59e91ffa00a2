dv/checkers/cal_lookup_chk.sv
dv/checkers/cal_lookup_pipe_chk.sv
dv/checkers/cal_ilm_replica_chk.sv
dv/checkers/cal_lookup_bind.sv
