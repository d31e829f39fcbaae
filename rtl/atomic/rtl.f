rtl/atomic/mhn_atomic_alu.sv
