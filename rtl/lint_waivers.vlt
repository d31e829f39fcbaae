`verilator_config

// packages hold the constants of every unit, so each instance uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/*_pkg.sv"

// the synchronized reset drives asynchronous resets, the ready outputs that
// follow it and the checkers' disable conditions, which verilator sees as one
// net used both ways
lint_off -rule SYNCASYNCNET -file "*rtl/top/mhn_slice.sv"
