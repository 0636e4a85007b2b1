# Macros in columns, in name order, for units whose macros all have their pins on one
# edge. Each pair of columns faces a shared channel of standard cells, the left column
# mirrored so that its pins are on its right edge, and the backs of neighbouring pairs
# meet across a narrow gap. The die is sized to fit (DIE_AREA and CORE_AREA in
# syn/config.mk), and MACRO_COLUMN_HEIGHT and MACRO_CHANNEL set the shape. With
# MACRO_COLUMN_KEY set to a generate block name (g_col), the macros are ordered by that
# block's index first.
set block [ord::get_db_block]
set core [$block getCoreArea]
set per_column $::env(MACRO_COLUMN_HEIGHT)
set channel [ord::microns_to_dbu $::env(MACRO_CHANNEL)]

# Macro origins on a grid that keeps their M4 pins on the M4 tracks and their edges
# on the placement sites
set grid_x [ord::microns_to_dbu 0.432]
set grid_y [ord::microns_to_dbu 2.16]
set gap_y $grid_y
set gap_back [ord::microns_to_dbu 2.16]
proc snap_up { value grid } {
  return [expr { (($value + $grid - 1) / $grid) * $grid }]
}

set names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] eq "BLOCK" } {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
if { [info exists ::env(MACRO_COLUMN_KEY)] && $::env(MACRO_COLUMN_KEY) ne "" } {
  set keyed {}
  foreach name $names {
    if { ![regexp "$::env(MACRO_COLUMN_KEY)\\\\?\\\[(\\d+)" $name _ key] } {
      error "Macro $name has no index of $::env(MACRO_COLUMN_KEY)"
    }
    lappend keyed [list $key $name]
  }
  set names {}
  foreach pair [lsort -integer -index 0 $keyed] {
    lappend names [lindex $pair 1]
  }
}

set x [snap_up [expr { [$core xMin] + $gap_back }] $grid_x]
set y0 [snap_up [expr { [$core yMin] + $gap_y * 4 }] $grid_y]
set column 0
set index 0
foreach name $names {
  set inst [$block findInst $name]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set row [expr { $index % $per_column }]
  if { $row == 0 && $index > 0 } {
    # Next column: across the channel, or across the gap to the next pair
    if { $column % 2 == 0 } {
      set x [snap_up [expr { $x + $width + $channel }] $grid_x]
    } else {
      set x [snap_up [expr { $x + $width + $gap_back }] $grid_x]
    }
    incr column
  }
  set y [expr { $y0 + $row * [snap_up [expr { $height + $gap_y }] $grid_y] }]

  # A mirrored macro is moved right by less than one M5 pitch, so that its pins, now on
  # its right edge, are centred on an M5 track as those of an unmirrored one are
  if { $column % 2 == 0 } {
    $inst setOrient MY
    set pitch [ord::microns_to_dbu 0.048]
    set shift [expr { ($pitch / 2 - $width % $pitch + $pitch) % $pitch }]
    $inst setLocation [expr { $x + $shift }] $y
  } else {
    $inst setOrient R0
    $inst setLocation $x $y
  }
  $inst setPlacementStatus FIRM
  incr index
}
puts "Placed $index macros in [expr { $column + 1 }] columns, right edge at\
  [format %.2f [ord::dbu_to_microns [expr { $x + $width }]]] um"
