rtl/top/mhn_slice_reset_chk.sv
