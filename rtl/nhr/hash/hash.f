rtl/nhr/hash/cal_nhr_hash_parse.sv
rtl/nhr/hash/cal_nhr_hash_crc.sv
rtl/nhr/hash/cal_nhr_hash_lane.sv
rtl/nhr/hash/cal_nhr_hash.sv
