rtl/pkg/cal_pkg.sv
rtl/if/cal_ilm_wr_if.sv
rtl/if/cal_epoch_if.sv
rtl/if/cal_cmd_if.sv
-f rtl/common/common.f
-f rtl/update/update.f
-f dv/models/models.f
-f dv/checkers/common.f
-f dv/checkers/update.f
dv/unit/update/cal_update_tb_pkg.sv
dv/unit/update/cal_update_tb.sv
