rtl/pkg/cal_pkg.sv
rtl/if/cal_seg_bus_if.sv
rtl/if/cal_dbuf_wr_if.sv
rtl/if/cal_desc_if.sv
rtl/if/cal_epoch_if.sv
rtl/if/cal_cfg_if.sv
rtl/if/cal_event_if.sv
-f rtl/ingress/ingress.f
-f dv/checkers/ingress.f
dv/unit/ingress/cal_ingress_tb_pkg.sv
dv/unit/ingress/cal_ingress_tb.sv
