rtl/pkg/cal_pkg.sv
rtl/if/cal_seg_bus_if.sv
rtl/if/cal_dbuf_rd_if.sv
rtl/if/cal_desc_if.sv
rtl/if/cal_lookup_if.sv
rtl/if/cal_result_if.sv
rtl/if/cal_cfg_if.sv
rtl/if/cal_event_if.sv
rtl/if/cal_stat_if.sv
-f rtl/common/common.f
-f rtl/exception/exception.f
-f dv/models/models.f
-f dv/checkers/common.f
-f dv/checkers/exception.f
dv/unit/exception/cal_punt_queue_tb_pkg.sv
dv/unit/exception/cal_punt_queue_tb.sv
