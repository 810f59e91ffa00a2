rtl/nhr/ingress/cal_nhr_ingress_window.sv
rtl/nhr/ingress/cal_nhr_ingress.sv
