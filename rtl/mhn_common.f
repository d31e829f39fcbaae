rtl/common/mhn_pkg.sv
rtl/common/mhn_reset_sync.sv
rtl/common/mhn_fifo.sv
rtl/common/mhn_rr_arbiter.sv
rtl/common/mhn_secded_pkg.sv
rtl/common/mhn_secded_enc.sv
rtl/common/mhn_secded_dec.sv
rtl/common/mhn_ram_sp.sv
rtl/common/mhn_ram_1r1w.sv
