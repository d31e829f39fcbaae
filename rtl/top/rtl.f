rtl/top/mhn_slice.sv
