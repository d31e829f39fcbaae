# one 333 MHz clock for the whole slice, asap7 units are picoseconds
set clock_period 3000
set io_max_delay [expr {$clock_period * 0.3}]

# One hold budget at every module boundary. A sender keeps each output stable
# until 112 ps after the clock at its port, the fast corner's 80 ps smallest
# insertion delay plus the 32 ps fast clock-to-output of DFFHQNx1, and a
# receiver takes its inputs as changing no earlier than that. A path that
# crosses modules is timed whole on the assembled layouts, so the maximum
# delays only steer each module's own optimization.
set io_hold_delay 112

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_hold_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min [expr {-$io_hold_delay}] [all_outputs]

# The slice's own reset is asynchronous to clk and reaches only the reset
# synchronizer, so it is false-pathed at the slice port and at the
# synchronizer's input. The synchronizer's output is held like any other
# module output.
if {$::env(DESIGN_NAME) eq "mhn_slice"} {
  set_false_path -from [get_ports rst_n]
}
if {$::env(DESIGN_NAME) eq "mhn_reset_sync"} {
  set_false_path -from [get_ports rst_async_n]
}
