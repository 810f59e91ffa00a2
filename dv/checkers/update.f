dv/checkers/cal_update_states_pkg.sv
dv/checkers/cal_update_chk.sv
dv/checkers/cal_update_bind.sv
dv/checkers/cal_update_state_chk.sv
dv/checkers/cal_update_state_bind.sv
