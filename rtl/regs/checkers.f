rtl/regs/mhn_regs_chk.sv
