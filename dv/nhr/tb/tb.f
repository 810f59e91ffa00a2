+incdir+dv/nhr/tb
dv/tb/cal_tb_ctl_if.sv
dv/tb/cal_tb_axi_if.sv
dv/nhr/tb/cal_nhr_tb_in_if.sv
dv/nhr/tb/cal_nhr_tb_out_if.sv
dv/nhr/tb/cal_nhr_tb_prot_if.sv
dv/nhr/tb/cal_nhr_tb_backdoor_if.sv
dv/nhr/tb/cal_nhr_tb_pkg.sv
dv/nhr/tb/cal_nhr_tb.sv
