# Macros in columns across the core, pin edges facing channels
#
# The register files and RAMs have all their pins on M4 along one edge. We
# stack the macros in columns, turn the first column on the left to face
# right (MY) and the last on the right to face left (R0), and put the columns
# between back to back in pairs. Every channel then has pins on both sides and
# gets an equal share of the free width, which must be at least the halo.
# The automatic placer had put pin edges against the core edge or against the
# pins of a neighbour, where the detailed router could not reach them.
#
# Each macro is also moved by less than a track to a fixed offset from the M5
# tracks (offset 0.012 um, pitch 0.048 um in the platform's make_tracks.tcl).
# A column of 128-word register files either routed clean or kept about one
# M4 violation per pin, depending on its exact x position. The offsets below
# routed the tail and the link receiver clean, but a transmitter column at
# one of them still failed, so the rule behind it is not known yet.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) min_channel stack_gap
set stack_gap [expr {min($stack_gap, 2.0)}]
set track_offset [expr {round(0.012 * $dbu)}]
set track_pitch [expr {round(0.048 * $dbu)}]

# Nearest place at or below x (dbu) with this phase to the M5 tracks
proc snap_down { x phase } {
  global track_offset track_pitch
  return [expr {$x - (($x - $track_offset - $phase) % $track_pitch)}]
}

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}

if { [llength $macros] > 0 } {
  # Stack into columns
  set columns {}
  set column {}
  set y $core_bottom
  foreach entry [lsort -dictionary -index 0 $macros] {
    set inst [lindex $entry 1]
    set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
    if { $y + $height > $core_top && [llength $column] > 0 } {
      lappend columns $column
      set column {}
      set y $core_bottom
    }
    lappend column [list $inst $y]
    set y [expr {$y + $height + $stack_gap}]
  }
  lappend columns $column

  # Width of each column, and of the channels
  set widths {}
  set total_width 0.0
  foreach column $columns {
    set width 0.0
    foreach item $column {
      set width [expr {max($width, [[[lindex $item 0] getMaster] getWidth] / double($dbu))}]
    }
    lappend widths $width
    set total_width [expr {$total_width + $width}]
  }
  set channels [expr {max(1, ([llength $columns] + 1) / 2)}]
  set channel [expr {floor(($core_right - $core_left - $total_width) / $channels * 10) / 10.0}]
  if { $channel < $min_channel } {
    error "macro_place.tcl: [llength $columns] columns of macros leave channels of $channel um"
  }
  puts "macro_place.tcl: [llength $macros] macros in [llength $columns] columns, channels of $channel um"

  # Columns of even index face right, the others left
  set x $core_left
  set index 0
  foreach column $columns width $widths {
    if { $index % 2 == 0 } {
      set orientation MY
    } else {
      set orientation R0
    }
    if { $index == [llength $columns] - 1 && $index % 2 == 1 } {
      set x [expr {$core_right - $width}]
    }
    foreach item $column {
      lassign $item inst y
      set macro_width [[$inst getMaster] getWidth]
      if { $orientation eq "MY" } {
        # Pin edge 0.036 um past a track, the nearest 0.012 um short of the next
        set edge [snap_down [expr {round($x * $dbu) + $macro_width + $track_pitch}] [expr {round(0.036 * $dbu)}]]
        set macro_x [expr {($edge - $macro_width) / double($dbu)}]
      } else {
        # Pin edge 0.024 um past a track, the next one at the pin's inner end
        set edge [snap_down [expr {round(($x + $width) * $dbu) - $macro_width}] [expr {round(0.024 * $dbu)}]]
        set macro_x [expr {$edge / double($dbu)}]
      }
      place_macro -macro_name [$inst getName] -location [list $macro_x $y] -orientation $orientation
      $inst setPlacementStatus FIRM
    }
    set x [expr {$x + $width}]
    if { $index % 2 == 0 } {
      set x [expr {$x + $channel}]
    }
    incr index
  }
}
