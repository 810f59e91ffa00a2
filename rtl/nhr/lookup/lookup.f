rtl/nhr/lookup/cal_nhr_replica.sv
rtl/nhr/lookup/cal_nhr_pipe.sv
rtl/nhr/lookup/cal_nhr_lookup.sv
