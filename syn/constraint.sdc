# one 333 MHz clock for the whole slice, asap7 units are picoseconds
set clock_period 3000
set io_max_delay [expr {$clock_period * 0.3}]

# A unit's inputs are launched by flops of a neighbouring unit on the same
# clock tree, so the earliest input is the fast corner's smallest insertion
# delay (80 ps) plus the fast clock-to-output of DFFHQNx1 (32 ps). An output
# must stay stable past the latest leaf (94 ps) plus the receiving flop's fast
# hold time (12 ps). Both are measured from the ideal clock at the port.
set io_min_input_delay 112
set io_min_output_delay -107

# A module laid out alone may take its own smallest insertion delay at the
# fast corner, from its own tree after clock tree synthesis, in place of the
# 80 ps, because in the slice its inputs come from flops at about the same
# depth. The flow reads a copy of this file from its results folder, so the
# table beside it is found through SDC_FILE.
set constraint_file [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : [info script]}]
set insertion_table [open [file join [file dirname $constraint_file] insertion_delay.tsv]]
foreach line [lrange [split [read $insertion_table] "\n"] 1 end] {
  lassign $line module insertion_delay
  if {$module eq $::env(DESIGN_NAME)} {
    set io_min_input_delay [expr {$insertion_delay + 32}]
  }
}
close $insertion_table

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_input_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_output_delay [all_outputs]

# rst_n only reaches the reset synchronizer's asynchronous pins, so it has no
# timing relation to clk
set_false_path -from [get_ports rst_n]
