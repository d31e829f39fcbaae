[tasks]
data48
data52

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
data48: read_slang mhn_secded_pkg.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_secded_formal.sv --top mhn_secded_formal -G DATA_W=48
data52: read_slang mhn_secded_pkg.sv mhn_secded_enc.sv mhn_secded_dec.sv mhn_secded_formal.sv --top mhn_secded_formal -G DATA_W=52
prep -top mhn_secded_formal

[files]
../rtl/common/mhn_secded_pkg.sv
../rtl/common/mhn_secded_enc.sv
../rtl/common/mhn_secded_dec.sv
mhn_secded_formal.sv
