# setup at the slow corner and hold at the fast corner, on the synthesized netlist before placement
suppress_msg 1140 1212
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
set macro_libs [list $lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_128x64.lib]

define_corners slow fast
# the library files of the platform's corners, where the macros have one view that serves both
foreach {corner process} {slow SS fast FF} {
  foreach lib [list AO_RVT_${process}_nldm_211120.lib.gz INVBUF_RVT_${process}_nldm_220122.lib.gz \
      OA_RVT_${process}_nldm_211120.lib.gz SEQ_RVT_${process}_nldm_220123.lib \
      SIMPLE_RVT_${process}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$lib
  }
  foreach lib $macro_libs {
    read_liberty -corner $corner $lib
  }
}

# abstracts of the macro runs of a unit top
if {[info exists ::env(BLOCK_VIEWS)]} {
  foreach view $::env(BLOCK_VIEWS) {
    read_liberty -corner slow ${view}_WC.lib
    read_liberty -corner fast ${view}_BC.lib
  }
}

read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# the reset is not buffered until placement, so only data pins are timed here
set_false_path -from [get_ports i_rst_n]

report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

# unit of a pin: the instance below the top, or the top itself for its own cells and ports
proc unit_of {name} {
  set levels [split $name /]
  if {[llength $levels] < 3} {
    return top
  }
  return [lindex $levels 0]
}

# worst paths, one per endpoint, and the worst of each pair of start and end units among them
set path_count 20
if {[info exists ::env(PATHS)]} {
  set path_count $::env(PATHS)
}
set pair_count 2000
set pairs [dict create]
set listed 0
puts "\nworst $path_count setup paths"
foreach path_end [find_timing_paths -path_delay max -corner slow -group_path_count $pair_count \
    -endpoint_path_count 1 -sort_by_slack] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set pair "[unit_of $start] -> [unit_of $end]"
  if {$listed < $path_count} {
    puts [format "  %9.1f  %-24s %s -> %s" $slack $pair $start $end]
    incr listed
  }
  if {![dict exists $pairs $pair]} {
    dict set pairs $pair [list $slack 0 $start $end]
  }
  dict set pairs $pair [lreplace [dict get $pairs $pair] 1 1 [expr {[lindex [dict get $pairs $pair] 1] + 1}]]
}
puts "\nworst path of each start and end unit among the $pair_count worst endpoints"
dict for {pair worst} $pairs {
  lassign $worst slack count start end
  puts [format "  %9.1f  %-24s %5d endpoints  %s -> %s" $slack $pair $count $start $end]
}

puts ""
report_checks -path_delay max -corner slow -group_path_count 1 -fields {net fanout} -digits 1
report_checks -path_delay min -corner fast -group_path_count 1 -digits 1
