rtl/pkg/cal_pkg.sv
rtl/if/cal_seg_bus_if.sv
rtl/if/cal_dbuf_wr_if.sv
rtl/if/cal_dbuf_rd_if.sv
rtl/if/cal_desc_if.sv
rtl/if/cal_lookup_if.sv
rtl/if/cal_result_if.sv
rtl/if/cal_ilm_wr_if.sv
rtl/if/cal_epoch_if.sv
rtl/if/cal_cmd_if.sv
rtl/if/cal_cfg_if.sv
rtl/if/cal_event_if.sv
rtl/if/cal_stat_if.sv
rtl/if/cal_axil_if.sv
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/lookup/lookup.f
-f rtl/update/update.f
-f rtl/editor/editor.f
-f rtl/exception/exception.f
-f rtl/regs/regs.f
rtl/cal_top.sv
