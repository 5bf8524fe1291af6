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

# unit budgets
# Every net between two units is valid at one time after the clock edge, listed below by the port name
# without its i_ or o_. The unit that drives the net has its output delay at the period less that
# time, and every unit that takes it has the time as its input delay, so a path across several units,
# through scp_vrf included, adds up to at most one period. Ports at the edge of the block keep the
# delays above.
set units {scp_issue scp_shadow scp_seq scp_vrf scp_alu scp_lsu scp_mac scp_rq scp_perm scp_mask}
set boundary_time {
  rst_n 1000
}
set boundary_min 20

set design [current_design]
if {$design in $units} {
  set groups [dict create]
  foreach port [concat $data_inputs [all_outputs]] {
    regsub {^[io]_} [regsub {\[.*$} [get_full_name $port] {}] {} net
    if {[dict exists $boundary_time $net]} {
      dict lappend groups [list $net [get_property $port direction]] $port
    }
  }
  dict for {key ports} $groups {
    lassign $key net direction
    set time [dict get $boundary_time $net]
    if {$direction eq "input"} {
      set_input_delay -max $time -clock i_clk {*}$reference $ports
      if {$net ne "rst_n"} {
        set_input_delay -min $boundary_min -clock i_clk {*}$reference $ports
      }
    } else {
      set_output_delay -max [expr {$clock_period - $time}] -clock i_clk {*}$reference $ports
      set_output_delay -min [expr {-$boundary_min}] -clock i_clk {*}$reference $ports
    }
  }
}

# drive and load of the unit and block ports
# make sta times the netlist before placement, where the reset is one net without buffers to every flop
# of the block, so it sets reset_ideal and the reset port is left without a driving cell
if {$design in $units || $design eq "scp_vpu"} {
  set driven_inputs $data_inputs
  if {[info exists reset_ideal]} {
    set driven_inputs [delete_from_list $driven_inputs [get_ports -quiet i_rst_n]]
  }
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
  set_load 4 [all_outputs]
}
