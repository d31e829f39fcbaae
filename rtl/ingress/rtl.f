rtl/ingress/mhn_ingress.sv
