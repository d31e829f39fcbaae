[tasks]
default
small

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
default: read_slang mhn_pkg.sv mhn_trk_pkg.sv mhn_trk_lowest_formal.sv --top mhn_trk_lowest_formal
small: read_slang -D MHN_SMALL mhn_pkg.sv mhn_trk_pkg.sv mhn_trk_lowest_formal.sv --top mhn_trk_lowest_formal
prep -top mhn_trk_lowest_formal

[files]
../rtl/common/mhn_pkg.sv
../rtl/tracker/mhn_trk_pkg.sv
mhn_trk_lowest_formal.sv
