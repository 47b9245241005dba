# Register-file macros in rows of columns, every pin edge on a channel of its own

# The macro has all its signal pins on one edge, one on every third M4 track, between the
# ends of its own M4 supply stripes. Where the macro placer turns two such edges towards each
# other a few um apart, the router cannot leave every pin without spacing faults, so we place
# the macros ourselves: unturned (pins to the left), in as few rows from the bottom of the
# core as leave each macro a channel of cell rows at least min_channel wide on its pin side.
set min_channel 15.0
set row_gap 2.16

# Positions snap to 2.16 um, a multiple of the row height and of the M4 and M5 track
# pitches, so that every pin sits on an M4 track. Each macro then moves right by half an M5
# pitch. With the pins right under M5 tracks the router dropped vias onto them whose M4 ends
# ran into the macro's supply stripes, and it left 688 violations on vg_np; half a track off,
# it leads each pin out along M4 first and none were left.
set grid 2.16
set track_offset 0.024

proc snap_up {value grid} {
  return [expr {ceil($value / $grid - 1e-9) * $grid}]
}

proc snap_down {value grid} {
  return [expr {floor($value / $grid + 1e-9) * $grid}]
}

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_width [expr {[$core dx] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]

set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}
set macros [lsort -index 0 -dictionary $macros]
set count [llength $macros]

if {$count > 0} {
  set master [[lindex $macros 0 1] getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]

  # Fewest rows that leave each column its channel
  set rows 1
  while {1} {
    set columns [expr {($count + $rows - 1) / $rows}]
    set channel [expr {$core_width / $columns - $width}]
    if {$channel >= $min_channel} {
      break
    }
    incr rows
  }
  if {$rows * ($height + $row_gap) > $core_height} {
    error "macro_columns: $count macros in $rows rows do not fit a core $core_height um high"
  }
  puts "macro_columns: $count macros in $rows rows of $columns, channels of\
    [format %.2f $channel] um"

  set index 0
  foreach entry $macros {
    set row [expr {$index / $columns}]
    set column [expr {$index % $columns}]
    set x [expr {$core_lx + ($column + 1) * $channel + $column * $width}]
    set y [expr {$core_ly + $row * ($height + $row_gap)}]
    set x [expr {[snap_down $x $grid] + $track_offset}]
    while {$x + $width > $core_lx + $core_width} {
      set x [expr {$x - $grid}]
    }
    set y [snap_up $y $grid]
    place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0
    incr index
  }
}
