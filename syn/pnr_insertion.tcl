foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $::env(ODB_FILE)
read_sdc $::env(TIMING_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl

# the clock is propagated before the placement estimate, which leaves out
# the wires of an ideal clock and would halve the latency
set_propagated_clock [all_clocks]
if {[info exists ::env(SPEF_FILE)]} {
  read_spef $::env(SPEF_FILE)
} else {
  estimate_parasitics -placement
}

report_clock_latency -digits 3
puts "register clock pins [llength [all_registers -clock_pins]]"
puts "routed [design_is_routed]"
