set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# 1.08 um is a whole number of sites and of rows
set grid 1.08
# A channel between two macros must hold a stripe of every power layer beside the 2 um halo of the
# macro grid. A 2 um channel stopped the power grid with PDN-0179.
set channel 10.8
# side of the queue that carries the head data of each lane
set lane_side {0 N 1 N 2 W 3 W 4 S 5 S 6 E 7 E}
# bits of one operand of the head data, and of one lane
set operand_width 256
set lane_width 32
# pins that take the data of the macro before
set data_inputs {scp_rq_mul {i_acc* i_mul*} scp_rq_sum {i_partial*} scp_rq_clip {i_product*}}

proc um {value} {
  global dbu
  return [expr {double($value) / $dbu}]
}

proc snap {value} {
  global grid
  return [expr {$grid * round($value / $grid)}]
}

proc average {points} {
  set x 0.0
  set y 0.0
  foreach point $points {
    set x [expr {$x + [lindex $point 0]}]
    set y [expr {$y + [lindex $point 1]}]
  }
  return [list [expr {$x / [llength $points]}] [expr {$y / [llength $points]}]]
}

# pin centres of a master in its own frame, by pin name
proc pin_centres {master} {
  set centres [dict create]
  foreach mterm [$master getMTerms] {
    set box [$mterm getBBox]
    dict set centres [$mterm getName] [list [um [expr {([$box xMin] + [$box xMax]) / 2}]] \
      [um [expr {([$box yMin] + [$box yMax]) / 2}]]]
  }
  return $centres
}

proc input_centre {master module} {
  global data_inputs
  set centres [pin_centres $master]
  set points {}
  foreach pattern [dict get $data_inputs $module] {
    dict for {name centre} $centres {
      if {[string match $pattern $name]} {
        lappend points $centre
      }
    }
  }
  if {[llength $points] == 0} {
    error "no data inputs on $module"
  }
  return [average $points]
}

# a point of the master frame in the placed frame of the orientation
proc orient_point {master orientation point} {
  lassign $point x y
  set width [um [$master getWidth]]
  set height [um [$master getHeight]]
  switch $orientation {
    R0 {return [list $x $y]}
    MX {return [list $x [expr {$height - $y}]]}
    MY {return [list [expr {$width - $x}] $y]}
    R180 {return [list [expr {$width - $x}] [expr {$height - $y}]]}
  }
}

# Macros are only mirrored, never turned, because the M6 power pins of a macro run must cross the
# M7 stripes of the top.
proc facing {master inputs side} {
  lassign $inputs x y
  set width [um [$master getWidth]]
  set height [um [$master getHeight]]
  switch $side {
    E {return [expr {$x <= $width / 2 ? "R0" : "MY"}]}
    W {return [expr {$x >= $width / 2 ? "R0" : "MY"}]}
    N {return [expr {$y <= $height / 2 ? "R0" : "MX"}]}
    S {return [expr {$y >= $height / 2 ? "R0" : "MX"}]}
  }
}

# macros by module and lane
set queue ""
set lanes [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set module [$master getName]
  if {$module eq "scp_rq_queue"} {
    set queue $inst
  } elseif {[dict exists $data_inputs $module] && [regexp {\[([0-9]+)\\?\]} [$inst getName] -> lane]} {
    dict set lanes $module $lane $inst
  } else {
    error "unexpected macro [$inst getName]"
  }
}
if {$queue eq ""} {
  error "no queue macro"
}
dict for {module pins} $data_inputs {
  if {![dict exists $lanes $module] || [dict size [dict get $lanes $module]] != [dict size $lane_side]} {
    error "expected [dict size $lane_side] macros of $module"
  }
}

set queue_master [$queue getMaster]
set queue_width [um [$queue_master getWidth]]
set queue_height [um [$queue_master getHeight]]
set queue_pins [pin_centres $queue_master]

# The multiply macro of a lane is placed beside the queue so that the centre of its operand pins
# faces the centre of the head data pins that feed it, because the head data leaves the queue late
# and the multiply takes most of the period. Coordinates are relative to the queue until the
# cluster is centred.
set wanted [dict create]
dict for {lane side} $lane_side {
  set points {}
  foreach operand {0 1} {
    for {set bit 0} {$bit < $lane_width} {incr bit} {
      set index [expr {$operand * $operand_width + $lane * $lane_width + $bit}]
      lappend points [dict get $queue_pins "o_head_data\[$index\]"]
    }
  }
  set head [average $points]
  set master [[dict get $lanes scp_rq_mul $lane] getMaster]
  set inputs [input_centre $master scp_rq_mul]
  set orientation [facing $master $inputs $side]
  lassign [orient_point $master $orientation $inputs] input_x input_y
  set along [expr {$side in {E W} ? [lindex $head 1] - $input_y : [lindex $head 0] - $input_x}]
  dict set wanted $lane [list $side $orientation $along $head]
}

# The multiply macros of one side keep a channel between them. Macros that would come closer are
# joined into a row at the mean of their wanted places.
set mul_master [[dict get $lanes scp_rq_mul 0] getMaster]
set mul_place [dict create]
foreach side {N E S W} {
  set order {}
  dict for {lane entry} $wanted {
    if {[lindex $entry 0] eq $side} {
      lappend order [list $lane [lindex $entry 2]]
    }
  }
  set length [um [expr {$side in {E W} ? [$mul_master getHeight] : [$mul_master getWidth]}]]
  set pitch [expr {$grid * ceil(($length + $channel) / $grid)}]
  set rows {}
  foreach item [lsort -real -index 1 $order] {
    lassign $item lane along
    set row [list [list $lane] $along]
    while {[llength $rows] > 0} {
      lassign [lindex $rows end] last_lanes last_total
      set last_count [llength $last_lanes]
      if {$last_total / $last_count + $last_count * $pitch <= [lindex $row 1] / [llength [lindex $row 0]]} {
        break
      }
      set count [llength [lindex $row 0]]
      set row [list [concat $last_lanes [lindex $row 0]] \
        [expr {$last_total + [lindex $row 1] - $count * $last_count * $pitch}]]
      set rows [lrange $rows 0 end-1]
    }
    lappend rows $row
  }
  set side_place [dict create]
  foreach row $rows {
    lassign $row row_lanes total
    set start [snap [expr {$total / [llength $row_lanes]}]]
    foreach lane $row_lanes {
      dict set side_place $lane $start
      set start [expr {$start + $pitch}]
    }
  }

  # the macros of a side stay within the edge of the queue, so the corners keep clear
  if {[dict size $side_place] == 0} {
    continue
  }
  set edge_length [expr {$side in {E W} ? $queue_height : $queue_width}]
  set first [::tcl::mathfunc::min {*}[dict values $side_place]]
  set last [expr {[::tcl::mathfunc::max {*}[dict values $side_place]] + $length}]
  if {$last - $first >= $edge_length} {
    set move [expr {($edge_length - $last - $first) / 2}]
  } else {
    set move [expr {min(max(-$first, 0.0), $edge_length - $last)}]
  }
  set move [snap $move]
  dict for {lane along} $side_place {
    dict set mul_place $lane [expr {$along + $move}]
  }
}

# Each sum and clip macro follows its multiply macro outwards in the order the data flows, centred
# on the macro before it and turned with its inputs inwards.
set places [list [list $queue 0.0 0.0 R0]]
dict for {lane entry} $wanted {
  lassign $entry side orientation
  set along [dict get $mul_place $lane]
  set edge [switch $side {
    E {expr {$queue_width + $channel}}
    N {expr {$queue_height + $channel}}
    default {expr {-$channel}}
  }]
  set previous {}
  dict for {module pins} $data_inputs {
    set inst [dict get $lanes $module $lane]
    set master [$inst getMaster]
    set width [um [$master getWidth]]
    set height [um [$master getHeight]]
    set length [expr {$side in {E W} ? $height : $width}]
    if {$module ne "scp_rq_mul"} {
      set orientation [facing $master [input_centre $master $module] $side]
      lassign $previous previous_along previous_length
      set along [snap [expr {$previous_along + ($previous_length - $length) / 2}]]
    }
    # the side away from the queue rounds outwards, so no channel gets narrower
    switch $side {
      E {
        set x [expr {$grid * ceil($edge / $grid)}]
        set y $along
        set edge [expr {$x + $width + $channel}]
      }
      W {
        set x [expr {$grid * floor(($edge - $width) / $grid)}]
        set y $along
        set edge [expr {$x - $channel}]
      }
      N {
        set x $along
        set y [expr {$grid * ceil($edge / $grid)}]
        set edge [expr {$y + $height + $channel}]
      }
      S {
        set x $along
        set y [expr {$grid * floor(($edge - $height) / $grid)}]
        set edge [expr {$y - $channel}]
      }
    }
    # the mirror along the side that brings the operand pins nearest to the head data
    if {$module eq "scp_rq_mul"} {
      lassign [lindex $entry 3] head_x head_y
      set mirrored [dict get {R0 MX MX R0 MY R180 R180 MY} $orientation]
      if {$side in {N S}} {
        set mirrored [dict get {R0 MY MY R0 MX R180 R180 MX} $orientation]
      }
      set best Inf
      foreach candidate [list $orientation $mirrored] {
        lassign [orient_point $master $candidate [input_centre $master $module]] input_x input_y
        set distance [expr {abs($x + $input_x - $head_x) + abs($y + $input_y - $head_y)}]
        if {$distance < $best} {
          set best $distance
          set chosen $candidate
        }
      }
      set orientation $chosen
      puts "lane $lane: multiply on side $side ($orientation), [format %.1f $best] um from its head data"
    }
    lappend places [list $inst $x $y $orientation]
    set previous [list $along $length]
  }
}

# the cluster in the middle of the core
set low_x Inf
set low_y Inf
set high_x -Inf
set high_y -Inf
foreach place $places {
  lassign $place inst x y
  set master [$inst getMaster]
  set low_x [expr {min($low_x, $x)}]
  set low_y [expr {min($low_y, $y)}]
  set high_x [expr {max($high_x, $x + [um [$master getWidth]])}]
  set high_y [expr {max($high_y, $y + [um [$master getHeight]])}]
}
set core_x [um [$core xMin]]
set core_y [um [$core yMin]]
set core_width [um [$core dx]]
set core_height [um [$core dy]]
set shift_x [snap [expr {$core_x + ($core_width - ($high_x - $low_x)) / 2 - $low_x}]]
set shift_y [snap [expr {$core_y + ($core_height - ($high_y - $low_y)) / 2 - $low_y}]]
puts "macro cluster [format %.1f [expr {$high_x - $low_x}]] x [format %.1f [expr {$high_y - $low_y}]] um\
  in a core of [format %.1f $core_width] x [format %.1f $core_height] um"
if {$high_x - $low_x > $core_width || $high_y - $low_y > $core_height} {
  error "the macros of scp_rq do not fit in the core"
}

# no two macros closer than a channel
set boxes {}
foreach place $places {
  lassign $place inst x y orientation
  set master [$inst getMaster]
  set x [expr {$x + $shift_x}]
  set y [expr {$y + $shift_y}]
  set box [list $x $y [expr {$x + [um [$master getWidth]]}] [expr {$y + [um [$master getHeight]]}]]
  foreach other $boxes {
    lassign $other name other_box
    lassign $box x0 y0 x1 y1
    lassign $other_box u0 v0 u1 v1
    set gap [expr {max($u0 - $x1, $x0 - $u1, $v0 - $y1, $y0 - $v1)}]
    if {$gap < $channel - 0.01} {
      error "[$inst getName] is [format %.2f $gap] um from $name"
    }
  }
  lappend boxes [list [$inst getName] $box]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}
