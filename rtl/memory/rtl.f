rtl/memory/mhn_mem_pkg.sv
rtl/memory/mhn_mem_poison.sv
rtl/memory/mhn_mem_read_hold.sv
rtl/memory/mhn_mem_read_contexts.sv
rtl/memory/mhn_mem_write_path.sv
rtl/memory/mhn_mem_master.sv
