rtl/pkg/cal_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/if/cal_epoch_if.sv
rtl/nhr/if/cal_nhr_req_if.sv
rtl/nhr/if/cal_nhr_result_if.sv
rtl/nhr/if/cal_nhr_wr_if.sv
rtl/nhr/if/cal_nhr_prot_if.sv
-f rtl/common/common.f
-f rtl/nhr/lookup/lookup.f
-f rtl/nhr/prot/prot.f
-f dv/models/models.f
-f dv/nhr/checkers/lookup.f
-f dv/nhr/checkers/prot.f
dv/nhr/unit/lookup/cal_nhr_lookup_tb.sv
