+incdir+dv/nhr/tb
dv/nhr/tb/cal_nhr_tb_in_if.sv
dv/nhr/tb/cal_nhr_tb_out_if.sv
dv/nhr/tb/cal_nhr_tb_prot_if.sv
dv/nhr/tb/cal_nhr_tb_backdoor_if.sv
dv/nhr/tb/cal_nhr_tb_pkg.sv
dv/nhr/tb/cal_nhr_chain_tb.sv
