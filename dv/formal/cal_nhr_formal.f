rtl/pkg/cal_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/if/cal_epoch_if.sv
rtl/nhr/if/cal_nhr_wr_if.sv
rtl/nhr/if/cal_nhr_prot_if.sv
rtl/nhr/if/cal_nhr_cmd_if.sv
-f rtl/common/common.f
-f dv/models/models.f
rtl/update/cal_update_cmd_fifo.sv
rtl/update/cal_update_seq.sv
rtl/update/cal_update_commit.sv
rtl/update/cal_update_log.sv
rtl/update/cal_update_pass.sv
rtl/update/cal_update_rmw.sv
rtl/update/cal_txn_core.sv
-f rtl/nhr/update/update.f
rtl/nhr/lookup/cal_nhr_replica.sv
rtl/nhr/lookup/cal_nhr_pipe.sv
-f rtl/nhr/prot/prot.f
dv/checkers/cal_update_states_pkg.sv
dv/formal/cal_formal_reset.sv
dv/formal/cal_nhr_formal_top.sv
