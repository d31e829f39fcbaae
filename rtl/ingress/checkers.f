rtl/ingress/mhn_ingress_chk.sv
