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
# through scp_vrf or scp_shadow where it passes, adds up to at most one period. Ports at the edge of
# the block keep the delays above.
set units {scp_issue scp_shadow scp_seq scp_vrf scp_alu scp_lsu scp_mac scp_rq scp_perm scp_mask}
# The times split the slack of each path of the whole-block synthesis between the runs on it, and the
# reset reaches a unit 250 ps after the block port, for the buffer tree of the block top. The status
# net sat_pending has a second port name, vxsat_pending.
set boundary_time {
  rreq 610 rgnt 1660 rvalid 1140 rdata 670 wreq 380 wgnt 1300 wbus 1050 eg_ready 430 kill 240
  disp_valid 1400 disp_ready 1880 disp_uop 1080 rpt 1380 cmt_tag 640
  dec_valid 710 dec_ready 1740 dec_uop 540 ren_valid 2030 ren_ready 1530 ren_uop 1720 ren_tag 770
  cand_valid 850 cand_uop 930 cand_st_valid 890 cand_st_trap 850 cand_st_cause 1100
  cand_st_elem 1010 cand_st_data 1100 cand_st_vl_valid 1110 cand_st_vl 1110 cand_rdone 1400
  cmt 1770 cmt_ready 790 cmt_fire 1880 cmt_kill 1750 rollback 1660 release 1500 reg_written 1260
  ret_valid 1090 ret_vxsat 1080
  win_unresp 1340 seq_unresp 930 seq_busy 1070 sat_busy 990 sat_pending 1060 vxsat_pending 1060
  vxsat_set 1740 vxsat_clear 2210 regions 610 buserr 1210 rst_n 1000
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
# Before placement the reset port drives the buffers and gates of every unit with no buffer of its own,
# so make sta sets reset_ideal and the port gets no driving cell.
if {$design in $units || $design eq "scp_vpu"} {
  set driven_inputs $data_inputs
  if {[info exists reset_ideal]} {
    set driven_inputs [delete_from_list $driven_inputs [get_ports -quiet i_rst_n]]
  }
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
  set_load 4 [all_outputs]
}
