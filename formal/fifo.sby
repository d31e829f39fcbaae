[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang mhn_fifo.sv mhn_formal_reset.sv mhn_fifo_formal.sv --top mhn_fifo_formal -G DEPTH=3
depth4: read_slang mhn_fifo.sv mhn_formal_reset.sv mhn_fifo_formal.sv --top mhn_fifo_formal -G DEPTH=4
prep -top mhn_fifo_formal

[files]
../rtl/common/mhn_fifo.sv
mhn_formal_reset.sv
mhn_fifo_formal.sv
