rtl/pkg/cal_pkg.sv
rtl/regs/cal_regs_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/if/cal_axil_if.sv
rtl/nhr/if/cal_nhr_cmd_if.sv
rtl/nhr/if/cal_nhr_cfg_if.sv
rtl/nhr/if/cal_nhr_prot_if.sv
rtl/nhr/if/cal_nhr_event_if.sv
rtl/regs/cal_axil_slave.sv
rtl/regs/cal_cmd_words.sv
rtl/exception/cal_event_counters.sv
rtl/exception/cal_sticky_first.sv
-f rtl/nhr/regs/regs.f
-f dv/nhr/checkers/regs.f
dv/nhr/unit/regs/cal_nhr_regs_tb.sv
