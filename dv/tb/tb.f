+incdir+dv/tb
dv/tb/cal_tb_ctl_if.sv
dv/tb/cal_tb_in_if.sv
dv/tb/cal_tb_out_if.sv
dv/tb/cal_tb_axi_if.sv
dv/tb/cal_tb_pkg.sv
dv/tb/cal_tb.sv
