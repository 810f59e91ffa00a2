rtl/pkg/cal_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/if/cal_epoch_if.sv
rtl/nhr/if/cal_nhr_cmd_if.sv
rtl/nhr/if/cal_nhr_wr_if.sv
rtl/nhr/if/cal_nhr_prot_if.sv
-f rtl/common/common.f
-f rtl/update/update.f
-f rtl/nhr/update/update.f
-f dv/models/models.f
-f dv/checkers/common.f
-f dv/nhr/checkers/update.f
dv/nhr/unit/update/cal_nhr_update_tb_pkg.sv
dv/nhr/unit/update/cal_nhr_update_tb.sv
