rtl/nhr/update/cal_nhr_update_decode.sv
rtl/nhr/update/cal_nhr_update_plain.sv
rtl/nhr/update/cal_nhr_update_port.sv
rtl/nhr/update/cal_nhr_update.sv
