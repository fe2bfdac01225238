# =============================================================================
# cellbuf_bank_macros.tcl : macro placement of one cell data bank
# =============================================================================

# The 4 x 2 tiling of the bank is placed as two blocks, one per macro column.
# Each block is a 2 x 2 array whose pin edges face a channel in its middle,
# where the write data registers and the read AND-OR of that column sit. The
# channel takes the core width left over by the macros.

set edge_space     2.16
set back_space     4.32
set row_space      4.32
set channel_min    30.0

# Macro corners are kept on a 2.16 um grid in y, a multiple of both the
# 0.27 um row pitch and the 0.048 um M4 track pitch, so that every macro pin
# lies on an M4 track. In x they are kept on a multiple of the site width.
set grid_x         0.432
set grid_y         2.16

# -----------------------------------------------------------------------------
# Macros by row and column
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [$block getDefUnits]
set core  [$block getCoreArea]

set macros [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} [$inst getName] -> row col]} {
    error "cellbuf_bank_macros.tcl: no row and column in [$inst getName]"
  }
  dict set macros $row,$col $inst
}

if {[dict size $macros] != 8} {
  error "cellbuf_bank_macros.tcl: [dict size $macros] macros, 8 expected"
}

set master       [[dict get $macros 0,0] getMaster]
set macro_width  [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]

# -----------------------------------------------------------------------------
# Block geometry
# -----------------------------------------------------------------------------
proc snap {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

set channel [expr {($core_x1 - $core_x0 - 2 * $edge_space - $back_space
                    - 4 * $macro_width) / 2.0}]
if {$channel < $channel_min} {
  error "cellbuf_bank_macros.tcl: channel of $channel um, $channel_min um needed"
}

# Columns from the left: west stack (pins east), channel, east stack (pins
# west), and the same again for macro column 1.
set x_west0 [snap [expr {$core_x0 + $edge_space}] $grid_x]
set x_east0 [snap [expr {$x_west0 + $macro_width + $channel}] $grid_x]
set x_west1 [snap [expr {$x_east0 + $macro_width + $back_space}] $grid_x]
set x_east1 [snap [expr {$x_west1 + $macro_width + $channel}] $grid_x]

set stack_height [expr {2 * $macro_height + $row_space}]
set y_low  [expr {round(($core_y0 + $core_y1 - $stack_height) / 2.0 / $grid_y) * $grid_y}]
set y_high [snap [expr {$y_low + $macro_height + $row_space}] $grid_y]

if {[expr {$x_east1 + $macro_width}] > $core_x1 || [expr {$y_high + $macro_height}] > $core_y1} {
  error "cellbuf_bank_macros.tcl: the macro blocks do not fit the core"
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# Rows 0 and 1 of a column face rows 2 and 3 across its channel.
set sites [list \
  0,0 MY $x_west0 $y_low   1,0 MY $x_west0 $y_high \
  2,0 R0 $x_east0 $y_low   3,0 R0 $x_east0 $y_high \
  0,1 MY $x_west1 $y_low   1,1 MY $x_west1 $y_high \
  2,1 R0 $x_east1 $y_low   3,1 R0 $x_east1 $y_high]

foreach {key orient x y} $sites {
  set inst [dict get $macros $key]
  $inst setPlacementStatus UNPLACED
  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM
  puts [format "cellbuf_bank_macros.tcl: row %s column %s %s at %.3f %.3f" \
          {*}[split $key ,] $orient $x $y]
}
puts [format "cellbuf_bank_macros.tcl: channels of %.3f and %.3f um" \
        [expr {$x_east0 - $x_west0 - $macro_width}] [expr {$x_east1 - $x_west1 - $macro_width}]]
