# ASAP7 libraries are in picoseconds
set clock_period 2500
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

# a combinational sub-module has no clock port, so its ports are timed against a virtual clock of
# the same period
set clock_port [get_ports -quiet i_clk]
create_clock -name i_clk -period $clock_period $clock_port

set data_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay -max $input_delay_max -clock i_clk $data_inputs
set_input_delay -min $input_delay_min -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
# a negative minimum output delay is the hold time of the receiving flop
set_output_delay -min [expr {-$output_delay_min}] -clock i_clk [all_outputs]
