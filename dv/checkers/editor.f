dv/checkers/cal_editor_chk.sv
dv/checkers/cal_editor_bind.sv
