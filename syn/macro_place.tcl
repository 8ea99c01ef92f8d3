# =============================================================================
# macro_place.tcl
# Macro columns with pins facing wide cell channels
# =============================================================================

# Every macro of the ASAP7 platform has all its pins on its left edge. The
# macros are stood in columns, two columns back to back, so every pin edge
# faces a channel of standard cell rows that holds the logic and the hold
# buffers of those pins. The automatic placer packed them at the halo
# distance, pin edge to pin edge, and left the cells no room beside the pins.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

# Channel width, gap between back-to-back columns and between stacked macros
set channel   [expr {round($::env(NYL_MACRO_CHANNEL) * $dbu)}]
set pair_gap  [expr {round(1.0 * $dbu)}]
set stack_gap [expr {round(2.0 * $dbu)}]

# Pins land on the 48 nm horizontal tracks of M4 when y is a multiple of it
set y_grid 48

proc snap_up {value grid} {
  return [expr {(($value + $grid - 1) / $grid) * $grid}]
}

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# By type, then by name, so the tiles of one memory stand together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
  }
}
set macros [lsort -index 0 [lsort -dictionary -index 1 $macros]]

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

# Columns are filled to the core height less a margin at each end, and the
# column count is made even so that every column has a partner
set core_width  [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set limit       [expr {$core_height - 2 * $stack_gap}]

set columns {}
set column  {}
set used    0
foreach entry $macros {
  set height [snap_up [expr {[[[lindex $entry 2] getMaster] getHeight] + $stack_gap}] $y_grid]
  if {[llength $column] && $used + $height - $stack_gap > $limit} {
    lappend columns $column
    set column {}
    set used   0
  }
  lappend column $entry
  set used [expr {$used + $height}]
}
lappend columns $column
if {[llength $columns] % 2} {
  lappend columns {}
}

proc column_width {column} {
  set width 0
  foreach entry $column {
    set width [expr {max($width, [[[lindex $entry 2] getMaster] getWidth])}]
  }
  return $width
}

set pairs [expr {[llength $columns] / 2}]
set array_width [expr {($pairs - 1) * $channel}]
foreach column $columns {
  set array_width [expr {$array_width + [column_width $column]}]
}
set array_width [expr {$array_width + $pairs * $pair_gap}]
if {$array_width + 2 * $channel > $core_width} {
  utl::error FLW 7001 "macro columns ([expr {$array_width / $dbu}] um) do not fit the core width"
}
puts "macro columns: [llength $macros] macros, $pairs column pairs"

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------

# The left column of a pair faces left (R0) and the right one faces right
# (MY), so each pair turns its pins outward. Each column is centred in height.
set x [expr {[$core xMin] + ($core_width - $array_width) / 2}]
set index 0
foreach column $columns {
  set width [column_width $column]
  if {$index % 2} {
    set orient MY
  } else {
    set orient R0
  }

  set stack 0
  foreach entry $column {
    set stack [expr {$stack + [snap_up [expr {[[[lindex $entry 2] getMaster] getHeight] + $stack_gap}] $y_grid]}]
  }
  set y [expr {[$core yMin] + ($core_height - $stack + $stack_gap) / 2}]
  set y [snap_up $y $y_grid]

  foreach entry $column {
    set master [[lindex $entry 2] getMaster]
    set left $x
    if {$orient eq "MY"} {
      set left [expr {$x + $width - [$master getWidth]}]
    }
    place_macro -macro_name [lindex $entry 1] \
      -location [list [expr {double($left) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation $orient
    set y [expr {$y + [snap_up [expr {[$master getHeight] + $stack_gap}] $y_grid]}]
  }

  if {$index % 2} {
    set x [expr {$x + $width + $channel}]
  } else {
    set x [expr {$x + $width + $pair_gap}]
  }
  incr index
}
