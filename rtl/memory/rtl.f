rtl/memory/mhn_mem_master.sv
