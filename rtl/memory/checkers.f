rtl/memory/mhn_memory_chk.sv
