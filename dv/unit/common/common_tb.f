rtl/pkg/cal_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f dv/checkers/common.f
dv/unit/common/cal_rf_2p_tb.sv
