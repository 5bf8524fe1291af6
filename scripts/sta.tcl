# setup and hold at the slow and fast corners, on a netlist before placement or on the block top with
# the laid-out units as abstracts
suppress_msg 1140 1212 1111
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

# abstracts of the macro runs of a unit top, or of the units under the block top
if {[info exists ::env(BLOCK_VIEWS)]} {
  foreach view $::env(BLOCK_VIEWS) {
    read_liberty -corner slow ${view}_WC.lib
    read_liberty -corner fast ${view}_BC.lib
  }
}

read_verilog $::env(NETLIST)
link_design $::env(TOP)

# the link makes a black box of a cell with no Liberty view, and its paths would go untimed
set black_boxes {}
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical] && [get_property $cell liberty_cell] eq "NULL"} {
    lappend black_boxes "[get_full_name $cell] ([get_property $cell ref_name])"
  }
}
if {[llength $black_boxes]} {
  puts "error: no timing model for [join $black_boxes {, }]"
  exit 1
}

# Before placement the reset port drives every unit with no buffer of its own, so the constraints leave
# it without a driving cell and the buffers and gates behind it are timed from an ideal net.
if {[info exists ::env(RESET_IDEAL)]} {
  set reset_ideal 1
}
read_sdc $::env(SDC)

set failed 0
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set slack [format %.1f [worst_slack -corner $corner -$delay]]
    puts [format "%-5s %-5s worst slack %9s" $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}
report_tns -digits 1

set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port]} {
  foreach {corner delay} {slow max fast min} {
    set paths [find_timing_paths -from $reset_port -path_delay $delay -corner $corner]
    if {[llength $paths] == 0} {
      puts "error: no timed path from i_rst_n"
      set failed 1
    } else {
      set path [lindex $paths 0]
      puts [format "reset %-5s %s slack %.1f to %s" $corner [expr {$delay eq "max" ? "setup" : "hold"}] \
        [get_property $path slack] [get_full_name [get_property $path endpoint]]]
    }
  }
}

# unit of a pin: the hierarchical instance or macro below the top whose name starts with u_, or the top
proc unit_of {name} {
  set levels [split $name /]
  set instance [lindex $levels 0]
  if {[llength $levels] < 2 || ![string match u_* $instance]} {
    return top
  }
  if {[llength $levels] == 2 && [string match *_ASAP7_* [get_property [get_cells $instance] ref_name]]} {
    return top
  }
  return $instance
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
    dict set pairs $pair [list $slack 0 $start $end $path_end]
  }
  dict set pairs $pair [lreplace [dict get $pairs $pair] 1 1 [expr {[lindex [dict get $pairs $pair] 1] + 1}]]
}
# each pair's worst path with its arrival where it leaves a unit, for the boundary times of the
# constraints
puts "\nworst path of each start and end unit among the $pair_count worst endpoints"
dict for {pair worst} $pairs {
  lassign $worst slack count start end path_end
  puts [format "  %9.1f  %-24s %5d endpoints  %s -> %s" $slack $pair $count $start $end]
  set crossings ""
  set previous ""
  foreach point [get_property $path_end points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {$previous ne "" && $unit ne [lindex $previous 0]} {
      append crossings [format " %s %.1f ->" {*}$previous]
    }
    set previous [list $unit [get_property $point arrival]]
  }
  if {$crossings ne ""} {
    puts "             leaves$crossings [lindex $previous 0]"
  }
}

puts ""
foreach corner {slow fast} {
  report_checks -path_delay max -corner $corner -group_path_count 1 -fields {net fanout} -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 1 -digits 1
}

exit $failed
