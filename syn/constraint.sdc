# one 333 MHz clock for the whole slice, asap7 units are picoseconds
set clock_period 3000
set io_max_delay [expr {$clock_period * 0.3}]
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# rst_n only reaches the reset synchronizer's asynchronous pins, so it has no
# timing relation to clk
set_false_path -from [get_ports rst_n]
