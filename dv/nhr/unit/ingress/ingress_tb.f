rtl/pkg/cal_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/ingress/cal_ingress_pkg.sv
rtl/if/cal_seg_bus_if.sv
rtl/if/cal_epoch_if.sv
rtl/nhr/if/cal_nhr_data_if.sv
rtl/nhr/if/cal_nhr_window_if.sv
rtl/nhr/if/cal_nhr_result_if.sv
rtl/nhr/if/cal_nhr_out_bus_if.sv
rtl/nhr/if/cal_nhr_event_if.sv
-f rtl/common/common.f
rtl/ingress/cal_ingress_contract.sv
-f rtl/nhr/ingress/ingress.f
-f rtl/nhr/output/output.f
-f dv/models/models.f
-f dv/checkers/common.f
-f dv/nhr/checkers/ingress.f
-f dv/nhr/checkers/output.f
dv/nhr/unit/ingress/cal_nhr_ingress_tb.sv
