`verilator_config

// packages hold the constants of every unit, so each instance uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/*_pkg.sv"
