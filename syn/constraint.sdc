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

# The run that takes a sub-module as a macro balances the clock of its own flops against the insertion
# delay of the macro, so the flops outside that drive and take the ports are clocked about as late as
# the flops inside. The port delays therefore count from the clock at one flop of the run, which is the
# ideal edge before clock-tree synthesis. A run without flops counts them from the edge.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {$reference_pin eq "" || [string compare $name $reference_pin] < 0} {
    set reference_pin $name
  }
}
set reference [expr {$reference_pin eq "" ? {} : [list -reference_pin [get_pins $reference_pin]]}]

set_input_delay -max $input_delay_max -clock i_clk {*}$reference $data_inputs
set_input_delay -min $input_delay_min -clock i_clk {*}$reference $data_inputs
set_output_delay -max $output_delay_max -clock i_clk {*}$reference [all_outputs]
# a negative minimum output delay is the hold time of the receiving flop
set_output_delay -min [expr {-$output_delay_min}] -clock i_clk {*}$reference [all_outputs]
