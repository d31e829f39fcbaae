rtl/io/mhn_io_slave.sv
