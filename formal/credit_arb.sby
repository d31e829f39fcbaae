[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang mhn_pkg.sv mhn_ingress_pkg.sv mhn_ingress_credit_arb.sv mhn_formal_reset.sv mhn_ingress_credit_arb_formal.sv --top mhn_ingress_credit_arb_formal --unroll-limit=20000
prep -top mhn_ingress_credit_arb_formal

[files]
../rtl/common/mhn_pkg.sv
../rtl/ingress/mhn_ingress_pkg.sv
../rtl/ingress/mhn_ingress_credit_arb.sv
mhn_formal_reset.sv
mhn_ingress_credit_arb_formal.sv
