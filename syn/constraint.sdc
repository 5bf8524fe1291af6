# ASAP7 libraries are in picoseconds
set clock_period 2500
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

create_clock -name i_clk -period $clock_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -max $input_delay_max -clock i_clk $data_inputs
set_input_delay -min $input_delay_min -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
# a negative minimum output delay is the hold time of the receiving flop
set_output_delay -min [expr {-$output_delay_min}] -clock i_clk [all_outputs]
