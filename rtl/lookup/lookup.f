rtl/lookup/cal_dbuf.sv
rtl/lookup/cal_lookup_pipe.sv
rtl/lookup/cal_lookup_sched.sv
rtl/lookup/cal_ilm_replica.sv
