rtl/regs/mhn_regs_pkg.sv
rtl/regs/mhn_regs_log.sv
rtl/regs/mhn_regs.sv
