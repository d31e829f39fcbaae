rtl/ingress/mhn_ingress_pkg.sv
rtl/ingress/mhn_ingress_vtime.sv
rtl/ingress/mhn_ingress_pool.sv
rtl/ingress/mhn_ingress_credit_arb.sv
rtl/ingress/mhn_ingress_rsp.sv
rtl/ingress/mhn_ingress.sv
