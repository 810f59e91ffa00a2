rtl/update/cal_update_cmd_fifo.sv
rtl/update/cal_update_seq.sv
rtl/update/cal_update_decode.sv
rtl/update/cal_update_commit.sv
rtl/update/cal_update_log.sv
rtl/update/cal_update_pass.sv
rtl/update/cal_update_rmw.sv
rtl/update/cal_txn_core.sv
rtl/update/cal_update_engine.sv
