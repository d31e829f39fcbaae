foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# The reset tree is not buffered before placement, so paths from the reset
# synchronizer are left to the placed design of make pnr.
set_false_path -from [get_cells -hierarchical u_reset_sync*]

set endpoints [concat [all_registers -data_pins] [all_outputs]]
report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 -digits 1
report_checks -path_delay max -to $endpoints -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 1 > $::env(REPORTS_DIR)/endpoints.txt

# input-to-output paths, which a unit laid out alone gets only what the two
# port delays leave of the period
report_checks -path_delay max -from [all_inputs] -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1 > $::env(REPORTS_DIR)/port_paths.txt
