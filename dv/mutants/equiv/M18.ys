# run from the checkout root after run.py --ids M18 has left its mutated copy
read_slang rtl/common/mhn_pkg.sv rtl/regs/mhn_regs_pkg.sv rtl/regs/mhn_regs_log.sv rtl/regs/mhn_regs.sv --top mhn_regs -D SYNTHESIS
hierarchy -top mhn_regs
proc
flatten
opt_clean
# the mutated detail wires differ by construction, so only what they feed is compared
rename -hide w:u_mem_log.log_detail w:mem_detail
rename mhn_regs gold
design -stash gold

read_slang build/mutants/M18/rtl/common/mhn_pkg.sv build/mutants/M18/rtl/regs/mhn_regs_pkg.sv build/mutants/M18/rtl/regs/mhn_regs_log.sv build/mutants/M18/rtl/regs/mhn_regs.sv --top mhn_regs -D SYNTHESIS
hierarchy -top mhn_regs
proc
flatten
opt_clean
rename -hide w:u_mem_log.log_detail w:mem_detail
rename mhn_regs gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
