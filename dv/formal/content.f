rtl/pkg/cal_pkg.sv
rtl/if/cal_ilm_wr_if.sv
rtl/if/cal_epoch_if.sv
rtl/if/cal_cmd_if.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/update/cal_update_cmd_fifo.sv
rtl/update/cal_update_seq.sv
rtl/update/cal_update_decode.sv
rtl/update/cal_update_commit.sv
rtl/update/cal_update_log.sv
rtl/update/cal_update_pass.sv
rtl/update/cal_update_rmw.sv
rtl/update/cal_txn_core.sv
rtl/update/cal_update_engine.sv
dv/checkers/cal_update_states_pkg.sv
dv/formal/cal_formal_reset.sv
dv/formal/cal_formal_content.sv
