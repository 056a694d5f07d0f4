set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set core_middle [expr {($core_bottom + $core_top) / 2.0}]

# MACROS BY ARRAY
# Each array's macros are found by name and sorted by column (and row), so that the floorplan
# follows the lanes of the datapath from left to right.
proc macro_column {name} {
  if {![regexp {g_col\\?\[(\d+)\\?\]} $name -> column]} {
    error "macro $name has no column index"
  }
  return $column
}

proc macro_row {name} {
  if {[regexp {g_row\\?\[(\d+)\\?\]} $name -> row]} {
    return $row
  }
  return 0
}

array set app {}
array set q {}
set cm {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  switch -glob -- $name {
    u_ddp.u_app.* { set app([macro_column $name],[macro_row $name]) $name }
    u_ddp.u_q.* { set q([macro_column $name]) $name }
    u_ddp.u_cm.* { lappend cm [list [macro_column $name] $name] }
    default { error "macro $name belongs to no array of the floorplan" }
  }
}
set cm [lsort -integer -index 0 $cm]
set app_columns [expr {[array size app] / 3}]
set q_columns [array size q]
if {[llength $cm] != 15 || [array size app] != 51 || $q_columns != 18} {
  error "expected 15 check-message, 51 APP and 18 Q macros"
}

# PIN EDGES
# Every macro keeps orientation R0, so all pins are on its left edge and no two pin edges face each
# other. Each pin edge looks into a channel of standard cells. The rows stop MACRO_ROWS_HALO_X short
# of every macro, which leaves the pin wires room to leave on M4 and turn onto M3 and M5.
set macros_placed 0

proc place_at {name x y} {
  global block macros_placed
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [$block findInst $name] setPlacementStatus FIRM
  incr macros_placed
}

# REGISTER FILE GRID
# The APP files (fakeregfile_128x64) draw their M4 supply rails 0.024 um from the pin column, well
# inside the 0.072 um that M4 keeps from wide metal, and the router can only reach their pins cleanly
# from some positions of the M3 and M5 tracks. Of the APP stacks of two hand floorplans, those with
# an M3 track across the pins, or an M5 track 0.004 um left of them, left hundreds of spacing
# violations at the pins, and those with their left edge 0.007 um right of an M3 track and 0.016 um
# right of an M5 track left none. Every register file is therefore placed exactly, with its left edge
# at 0.124 um plus a multiple of 0.144 um (the M3 tracks lie at 0.009 um plus multiples of 0.036 um,
# the M5 tracks at 0.012 um plus multiples of 0.048 um), and its bottom edge on a multiple of
# 0.048 um, which keeps its pins on M4 tracks.
proc grid_value {value offset pitch} {
  global dbu
  set offset_units [expr {round($offset * $dbu)}]
  set pitch_units [expr {round($pitch * $dbu)}]
  set steps [expr {round((round($value * $dbu) - $offset_units) / double($pitch_units))}]
  return [expr {double($offset_units + $steps * $pitch_units) / $dbu}]
}

proc place_file_at {name x y} {
  global block macros_placed
  set x [grid_value $x 0.124 0.144]
  set y [grid_value $y 0.0 0.048]
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
  [$block findInst $name] setPlacementStatus FIRM
  incr macros_placed
}

# CHECK-MESSAGE MEMORY
# Columns 0 to 7 form a row along the top edge and columns 8 to 14 a row along the bottom, so that
# each row lies above or below the lanes that it serves. Every macro has its channel on its left.
set cm_margin 6.0
set cm_width 33.25
set cm_height 84.0
set top_count 8
set bottom_count [expr {[llength $cm] - $top_count}]
set top_pitch [expr {($core_right - $core_left) / $top_count}]
set bottom_pitch [expr {($core_right - $core_left) / $bottom_count}]
foreach entry $cm {
  lassign $entry column name
  if {$column < $top_count} {
    set x [expr {$core_left + ($column + 1) * $top_pitch - $cm_width - $cm_margin}]
    set y [expr {$core_top - $cm_height - $cm_margin}]
  } else {
    set x [expr {$core_left + ($column - $top_count + 1) * $bottom_pitch - $cm_width - $cm_margin}]
    set y [expr {$core_bottom + $cm_margin}]
  }
  place_at $name $x $y
}

# APP AND Q REGISTER FILES
# The register files stand in 18 stacks along the middle of the die, nine above the middle line and
# nine below. A stack holds the three rows of one APP column and one Q column, with the Q file at its
# outer end, and has its channel on its left. The upper stacks take APP columns 0 to 8 and Q columns
# 0 to 8, the lower ones the rest, so each stack sits among the check processors of its lanes and
# the shifter between the two halves. The last lower stack holds a Q file alone.
set file_width 8.36
set app_height 33.6
set q_height 28.0
set stack_gap 2.16
set middle_gap 3.0
set stacks 9
set stack_pitch [expr {($core_right - $core_left) / $stacks}]
for {set position 0} {$position < 2 * $stacks} {incr position} {
  set upper [expr {$position < $stacks}]
  set slot [expr {$position % $stacks}]
  set x [expr {$core_left + ($slot + 1) * $stack_pitch - $file_width - $cm_margin}]
  set files {}
  set app_column $position
  if {$app_column < $app_columns} {
    foreach row {0 1 2} {
      lappend files [list $app($app_column,$row) $app_height]
    }
  }
  if {$position < $q_columns} {
    lappend files [list $q($position) $q_height]
  }
  set offset [expr {$middle_gap / 2.0}]
  foreach file $files {
    lassign $file name height
    if {$upper} {
      set y [expr {$core_middle + $offset}]
    } else {
      set y [expr {$core_middle - $offset - $height}]
    }
    place_file_at $name $x $y
    set offset [expr {$offset + $height + $stack_gap}]
  }
}

if {$macros_placed != 84} {
  error "placed $macros_placed macros of 84"
}
