# Macro placement in columns

# Every RAM macro of the platform has its signal pins on M4 along its left
# edge, 0.144 um apart, next to the ends of its own M4 supply rails. The router
# reaches such a pin only with a via beside it, so each pin edge faces a channel
# whose first microns are free of M5 supply straps. Macros stand in columns, two
# columns back to back, pins outward, and the pin edges sit halfway between the
# straps of the platform's M5 grid (5.4 um pitch, pair centred 0.396 um right
# of the core edge).
set strap_pitch 5.4
set strap_pair_offset 0.396
set pin_offset [expr {$strap_pair_offset + $strap_pitch / 2}]

# M4 and M5 tracks lie every 0.048 um, 0.012 um from the die edge
set track_pitch 0.048
set row_gap 1.056
set core_margin 2.0
set keepout_pin 2.0
set keepout_other 0.5

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

proc snap_up {value pitch} {
  return [expr {ceil($value / $pitch - 1e-6) * $pitch}]
}

# Move a pin edge by under half a track so that the nearest M5 track lies just
# outside it, half a track from the pin centre. A via on that track then keeps
# its M4 enclosure clear of the macro's supply rails.
proc align_edge {edge outward pitch} {
  set offset [expr {$pitch / 4 - $outward * $pitch / 4}]
  return [expr {round(($edge - $offset) / $pitch) * $pitch + $offset}]
}

# Check each master's pins and count them
set masters {}
set macros {}
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]] {
  set master [$inst getMaster]
  set name [$master getName]
  if {![dict exists $masters $name]} {
    set width [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]
    set pins 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        continue
      }
      incr pins
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          if {[$box xMin] > 0.1 * $dbu} {
            error "macro_place: pin [$mterm getName] of $name is not on the left edge"
          }
        }
      }
    }
    # Give each pin edge a channel side of 2.7 um, more for dense pins
    set side [expr {max(2.7, 1.2 * $pins / $height)}]
    dict set masters $name [list $width $height $side]
  }
  dict lappend macros $name $inst
}

# Fill columns of each master, evenly, and pair them back to back
set usable [expr {$core_uy - $core_ly - 2 * $core_margin}]
set pairs {}
dict for {name insts} $macros {
  lassign [dict get $masters $name] width height side
  set pitch [snap_up [expr {$height + $row_gap}] $track_pitch]
  set per_column [expr {int(($usable + $row_gap) / $pitch)}]
  if {$per_column < 1} {
    error "macro_place: $name is taller than the core"
  }
  set count [llength $insts]
  set columns [expr {($count + $per_column - 1) / $per_column}]
  set start 0
  set column_list {}
  for {set column 0} {$column < $columns} {incr column} {
    set size [expr {($count - $start + $columns - $column - 1) / ($columns - $column)}]
    lappend column_list [lrange $insts $start [expr {$start + $size - 1}]]
    incr start $size
  }
  foreach {left right} $column_list {
    set span [expr {$right eq "" ? $width : 2 * $width}]
    set pair_width [snap_up $span $strap_pitch]
    lappend pairs [list $name $width $height $side $pitch $pair_width $left $right]
  }
}

# Spread the pairs over the core width, in whole strap pitches
set taken 0.0
foreach pair $pairs {
  set taken [expr {$taken + [lindex $pair 5]}]
}
set free [expr {$core_ux - $core_lx - $taken}]
set channel [expr {floor($free / ([llength $pairs] + 1) / $strap_pitch) * $strap_pitch}]
set x [expr {$core_lx + $pin_offset + $channel}]
set previous_side 0.0
set placed 0
foreach pair $pairs {
  lassign $pair name width height side pitch pair_width left right
  if {$channel < $previous_side + $side} {
    error "macro_place: channels of $channel um leave the pins of $name too little room"
  }

  # Place the left column pins left, the right one pins right
  set stack [expr {$pitch * max([llength $left], [llength $right]) - $row_gap}]
  set y0 [snap_up [expr {$core_ly + ($core_uy - $core_ly - $stack) / 2}] $track_pitch]
  set left_x [align_edge $x -1 $track_pitch]
  set right_x [expr {[align_edge [expr {$x + $pair_width}] 1 $track_pitch] - $width}]
  foreach {column orientation x_macro} [list $left R0 $left_x $right MY $right_x] {
    set y $y0
    foreach inst $column {
      place_macro -macro_name [$inst getName] -location [list [format %.3f $x_macro] [format %.3f $y]] -orientation $orientation -exact
      $inst setPlacementStatus FIRM
      incr placed
      set y [expr {$y + $pitch}]
    }
  }

  # Keep global placement off the pair and its pin edges. The blockage is soft
  # because the tap cells of the rows left in it are fixed.
  set right_keepout [expr {$right eq "" ? $keepout_other : $keepout_pin}]
  set box [list [expr {$x - $keepout_pin}] [expr {$y0 - $keepout_other}] \
    [expr {$x + $pair_width + $right_keepout}] [expr {$y0 + $stack + $keepout_other}]]
  set blockage [odb::dbBlockage_create $block {*}[lmap value $box {expr {round($value * $dbu)}}]]
  $blockage setSoft

  set x [expr {$x + $pair_width + $channel}]
  set previous_side [expr {$right eq "" ? 0.0 : $side}]
}
if {$x - $channel > $core_ux - $previous_side} {
  error "macro_place: the macros do not fit in the core"
}
puts "macro_place: $placed macros in [llength $pairs] column pairs, channels of $channel um"
