rtl/io/mhn_io_pkg.sv
rtl/io/mhn_io_splitter.sv
rtl/io/mhn_io_gather.sv
rtl/io/mhn_io_rdata.sv
rtl/io/mhn_io_bresp.sv
rtl/io/mhn_io_slave.sv
