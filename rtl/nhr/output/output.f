rtl/nhr/output/cal_nhr_output.sv
