rtl/common/mhn_pkg.sv
rtl/common/mhn_reset_sync.sv
rtl/common/mhn_fifo.sv
rtl/common/mhn_rr_arbiter.sv
