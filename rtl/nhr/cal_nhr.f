rtl/pkg/cal_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/ingress/cal_ingress_pkg.sv
rtl/if/cal_seg_bus_if.sv
rtl/if/cal_epoch_if.sv
rtl/if/cal_axil_if.sv
rtl/nhr/if/cal_nhr_out_bus_if.sv
rtl/nhr/if/cal_nhr_data_if.sv
rtl/nhr/if/cal_nhr_window_if.sv
rtl/nhr/if/cal_nhr_req_if.sv
rtl/nhr/if/cal_nhr_result_if.sv
rtl/nhr/if/cal_nhr_wr_if.sv
rtl/nhr/if/cal_nhr_prot_if.sv
rtl/nhr/if/cal_nhr_cfg_if.sv
rtl/nhr/if/cal_nhr_event_if.sv
rtl/nhr/if/cal_nhr_cmd_if.sv
-f rtl/common/common.f
rtl/ingress/cal_ingress_contract.sv
rtl/update/cal_update_cmd_fifo.sv
rtl/update/cal_update_seq.sv
rtl/update/cal_update_commit.sv
rtl/update/cal_update_log.sv
rtl/update/cal_update_pass.sv
rtl/update/cal_update_rmw.sv
rtl/update/cal_txn_core.sv
rtl/exception/cal_event_counters.sv
rtl/exception/cal_sticky_first.sv
rtl/regs/cal_regs_pkg.sv
rtl/regs/cal_axil_slave.sv
rtl/regs/cal_cmd_words.sv
-f rtl/nhr/ingress/ingress.f
-f rtl/nhr/hash/hash.f
-f rtl/nhr/lookup/lookup.f
-f rtl/nhr/prot/prot.f
-f rtl/nhr/update/update.f
-f rtl/nhr/output/output.f
-f rtl/nhr/regs/regs.f
rtl/nhr/cal_nhr_top.sv
