[tasks]
n3
n8

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang mhn_rr_arbiter.sv mhn_formal_reset.sv mhn_rr_arbiter_formal.sv --top mhn_rr_arbiter_formal -G N=3
n8: read_slang mhn_rr_arbiter.sv mhn_formal_reset.sv mhn_rr_arbiter_formal.sv --top mhn_rr_arbiter_formal -G N=8
prep -top mhn_rr_arbiter_formal

[files]
../rtl/common/mhn_rr_arbiter.sv
mhn_formal_reset.sv
mhn_rr_arbiter_formal.sv
