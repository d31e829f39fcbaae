rtl/common/mhn_fifo_chk.sv
rtl/common/mhn_rr_arbiter_chk.sv
