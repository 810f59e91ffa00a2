dv/checkers/cal_txn_chk.sv
dv/checkers/cal_txn_bind.sv
