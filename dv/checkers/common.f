dv/checkers/cal_fifo_chk.sv
dv/checkers/cal_fifo_ram_chk.sv
dv/checkers/cal_rf_2p_chk.sv
dv/checkers/cal_rf_2p_parity_chk.sv
dv/checkers/cal_common_bind.sv
