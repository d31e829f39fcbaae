suppress_msg 1212
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# Synthesis leaves every net unbuffered, so the reset synchronizer alone
# would drive every reset pin. The ports and nets are buffered by gain, as
# the layout flow buffers them later, but without placement or wires.
set_dont_use $::env(DONT_USE_CELLS)
buffer_ports
repair_design -pre_placement

set endpoints [concat [all_registers -data_pins] [all_outputs]]
report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 -digits 1
report_checks -path_delay max -to $endpoints -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 1 > $::env(REPORTS_DIR)/endpoints.txt

# input-to-output paths, which a unit laid out alone gets only what the two
# port delays leave of the period
report_checks -path_delay max -from [all_inputs] -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1 > $::env(REPORTS_DIR)/port_paths.txt

# recovery and removal
set async_pins [all_registers -async_pins]
report_checks -path_delay max -to $async_pins -digits 1
report_checks -path_delay min -to $async_pins -digits 1
foreach {check delay} {recovery max removal min} {
  set worst ""
  foreach end [find_timing_paths -path_delay $delay -to $async_pins] {
    if {[$end check_role] eq $check} {
      set worst [get_property $end slack]
    }
  }
  if {$worst eq ""} {
    error "no $check check"
  }
  puts [format "worst %s slack %.1f" $check $worst]
  if {$worst < 0} {
    error "$check violated"
  }
}
