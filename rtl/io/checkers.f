rtl/io/mhn_io_chk.sv
