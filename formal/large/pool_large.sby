[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D MHN_SMALL mhn_pkg.sv mhn_ingress_pkg.sv mhn_ingress_pool.sv mhn_formal_reset.sv mhn_ingress_pool_formal.sv --top mhn_ingress_pool_formal --unroll-limit=20000 -G TRACKER_COUNT=12 -G REQUESTER_COUNT=5 -G PARTITION_COUNT=3
prep -top mhn_ingress_pool_formal

[files]
../../rtl/common/mhn_pkg.sv
../../rtl/ingress/mhn_ingress_pkg.sv
../../rtl/ingress/mhn_ingress_pool.sv
../mhn_formal_reset.sv
../mhn_ingress_pool_formal.sv
