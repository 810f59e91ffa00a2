rtl/ingress/cal_ingress_pkg.sv
rtl/ingress/cal_ingress_contract.sv
rtl/ingress/cal_ingress_admit.sv
rtl/ingress/cal_ingress_parse.sv
rtl/ingress/cal_ingress_header.sv
rtl/ingress/cal_ingress_desc_queue.sv
rtl/ingress/cal_ingress.sv
