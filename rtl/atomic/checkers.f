rtl/atomic/mhn_atomic_chk.sv
