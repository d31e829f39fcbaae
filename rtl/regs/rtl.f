rtl/regs/mhn_regs.sv
