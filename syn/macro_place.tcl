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

# A unit can guard its pin edges (MACRO_PIN_GUARD = 1). The power pins of a
# 128-word register file end 0.048 um inside the pin edge and count as wide
# metal, which wants 0.072 um. On a pin in a power pin's rows, a via inside
# the pin, one on the nearest M5 track outside it, or one dropped into the
# 0.076 um gap behind the pin broke that spacing, one per pin along a whole
# column. With the guard, right-facing edges take the same phase as
# left-facing ones, and M5 is blocked from 0.036 um outside each pin edge
# to the macro's M4 obstruction, so every pin leaves on M4 to the second
# track out. The blockage counts as minimum width, so that track stays free.
set pin_guard [expr {[info exists ::env(MACRO_PIN_GUARD)] && $::env(MACRO_PIN_GUARD) eq "1"}]
set right_phase [expr {$pin_guard ? 0.024 : 0.036}]
set guard_out [expr {round(0.036 * $dbu)}]
set guard_in [expr {round(0.1 * $dbu)}]
set m5 [[ord::get_db_tech] findLayer M5]

# A unit can also set a gap between columns placed back to back
# (MACRO_BACK_GAP, um). The RAMs' M4 obstruction reaches their edges and
# counts as wide metal, so two of them need 0.072 um between them.
set back_gap 0.0
if { [info exists ::env(MACRO_BACK_GAP)] && $::env(MACRO_BACK_GAP) ne "" } {
  set back_gap $::env(MACRO_BACK_GAP)
}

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
  set total_width [expr {$total_width + ([llength $columns] - 1) / 2 * $back_gap}]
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
      if { $index > 0 } {
        set x [expr {$x + $back_gap}]
      }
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
        # Pin edge 0.036 um past a track, the nearest 0.012 um short of the
        # next, or with the guard 0.024 um past it, mirroring the left-facing
        set edge [snap_down [expr {round($x * $dbu) + $macro_width + $track_pitch}] [expr {round($right_phase * $dbu)}]]
        set macro_x [expr {($edge - $macro_width) / double($dbu)}]
      } else {
        # Pin edge 0.024 um past a track, the next one at the pin's inner end
        set edge [snap_down [expr {round(($x + $width) * $dbu) - $macro_width}] [expr {round(0.024 * $dbu)}]]
        set macro_x [expr {$edge / double($dbu)}]
      }
      place_macro -macro_name [$inst getName] -location [list $macro_x $y] -orientation $orientation
      $inst setPlacementStatus FIRM

      if { $pin_guard } {
        set box [$inst getBBox]
        if { $orientation eq "MY" } {
          set guard_left [expr {[$box xMax] - $guard_in}]
          set guard_right [expr {[$box xMax] + $guard_out}]
        } else {
          set guard_left [expr {[$box xMin] - $guard_out}]
          set guard_right [expr {[$box xMin] + $guard_in}]
        }
        set guard [odb::dbObstruction_create $block $m5 $guard_left [$box yMin] $guard_right [$box yMax]]
        $guard setEffectiveWidth [$m5 getWidth]
      }
    }
    set x [expr {$x + $width}]
    if { $index % 2 == 0 } {
      set x [expr {$x + $channel}]
    }
    incr index
  }
}
