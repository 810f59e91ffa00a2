rtl/pkg/cal_pkg.sv
rtl/exception/cal_punt_place.sv
dv/formal/cal_formal_reset.sv
dv/formal/cal_punt_formal_top.sv
