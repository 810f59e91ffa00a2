rtl/pkg/cal_pkg.sv
rtl/nhr/cal_nhr_pkg.sv
rtl/nhr/if/cal_nhr_cfg_if.sv
rtl/nhr/if/cal_nhr_window_if.sv
rtl/nhr/if/cal_nhr_req_if.sv
-f rtl/nhr/hash/hash.f
-f dv/nhr/checkers/hash.f
dv/nhr/unit/hash/cal_nhr_hash_ref_pkg.sv
dv/nhr/unit/hash/cal_nhr_hash_tb.sv
