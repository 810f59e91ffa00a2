rtl/pkg/cal_pkg.sv
rtl/if/cal_desc_if.sv
rtl/if/cal_lookup_if.sv
rtl/if/cal_result_if.sv
rtl/if/cal_ilm_wr_if.sv
rtl/if/cal_epoch_if.sv
rtl/if/cal_cmd_if.sv
-f rtl/common/common.f
-f rtl/lookup/lookup.f
-f dv/models/models.f
dv/checkers/cal_update_states_pkg.sv
dv/formal/cal_formal_writer.sv
dv/formal/cal_formal_reset.sv
dv/formal/cal_formal_top.sv
