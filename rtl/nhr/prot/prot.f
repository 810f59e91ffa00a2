rtl/nhr/prot/cal_nhr_prot.sv
