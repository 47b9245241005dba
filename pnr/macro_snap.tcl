# Macro pins on the routing tracks, after the macro placer

# The placer leaves macros at any position. We move each one by less than a track so that its
# signal pins sit on M4 tracks and halfway between two M5 tracks, which is where the columns
# of pnr/macro_columns.tcl put them too. An M5 track right over a pin edge draws vias whose M4
# ends run into the macro's own supply stripes, while half a track off the router leads each
# pin out from the M5 track just outside the macro.
proc track_grid {block layer_name axis} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  if {$axis eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  set origin [lindex $lines 0]
  set pitch [expr {[lindex $lines 1] - $origin}]
  return [list $origin $pitch]
}

# Offset of a coordinate from the nearest point of origin + k * pitch, in (-pitch/2, pitch/2]
proc off_grid {value origin pitch} {
  set offset [expr {($value - $origin) % $pitch}]
  if {$offset > $pitch / 2} {
    set offset [expr {$offset - $pitch}]
  }
  return $offset
}

set block [ord::get_db_block]
lassign [track_grid $block M5 x] m5_origin m5_pitch
lassign [track_grid $block M4 y] m4_origin m4_pitch
set m5_between [expr {$m5_origin + $m5_pitch / 2}]

set moved 0
foreach inst [find_macros] {
  set master [$inst getMaster]

  # Centre of the first signal pin in the master's own coordinates
  set pin_box ""
  foreach mterm [$master getMTerms] {
    if {[lsearch -exact {POWER GROUND} [$mterm getSigType]] < 0} {
      set pin_box [$mterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }
  set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]

  # The same point in the design, as the instance is turned
  set box [$inst getBBox]
  set orient [$inst getOrient]
  switch $orient {
    R0 {
      set x [expr {[$box xMin] + $pin_x}]
      set y [expr {[$box yMin] + $pin_y}]
    }
    R180 {
      set x [expr {[$box xMax] - $pin_x}]
      set y [expr {[$box yMax] - $pin_y}]
    }
    MX {
      set x [expr {[$box xMin] + $pin_x}]
      set y [expr {[$box yMax] - $pin_y}]
    }
    MY {
      set x [expr {[$box xMax] - $pin_x}]
      set y [expr {[$box yMin] + $pin_y}]
    }
    default {
      puts "macro_snap: [$inst getName] is turned $orient and is left where it is"
      continue
    }
  }

  set dx [expr {-[off_grid $x $m5_between $m5_pitch]}]
  set dy [expr {-[off_grid $y $m4_origin $m4_pitch]}]
  if {$dx != 0 || $dy != 0} {
    lassign [$inst getLocation] location_x location_y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$location_x + $dx}] [expr {$location_y + $dy}]
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macro_snap: $moved of [llength [find_macros]] macros moved onto the tracks"
