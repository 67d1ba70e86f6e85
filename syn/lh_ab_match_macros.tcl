# Payload macro placement of the A/B matcher, sourced by the flow before the macro placer

# The 128 register file macros have every signal pin on one 28 um edge. We stand them in 16 stacks of eight,
# two stacks back to back, so that the pins of every stack face a channel of standard cells. Payload column 0
# takes the left half of the core and column 1 the right half, each with its rows in order. The macros are
# locked so that the macro placer that follows leaves them where they are.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]

set macro_width 8.36
set macro_pitch 31.0
set site_width 0.054
set row_height 0.27
set edge_channel 20.0
set inner_channel 30.0
set back_gap 1.0
set bottom_margin 10.0
set pair_width [expr {2 * $macro_width + $back_gap}]
set levels 8

proc on_grid {value step} {
  return [expr {round($value / $step) * $step}]
}

for {set stack 0} {$stack < 16} {incr stack} {
  set pair [expr {$stack / 2}]
  set right [expr {$stack % 2}]
  set column [expr {$stack / 8}]
  set x [expr {$core_x + $edge_channel + $pair * ($pair_width + $inner_channel)}]
  if {$right} {
    set x [expr {$x + $macro_width + $back_gap}]
    set orientation MY
  } else {
    set orientation R0
  }
  set x [on_grid $x $site_width]
  for {set level 0} {$level < $levels} {incr level} {
    set row [expr {($stack % 8) * $levels + $level}]
    set y [on_grid [expr {$core_y + $bottom_margin + $level * $macro_pitch}] $row_height]
    set name "u_table.u_payload.g_macros.g_row\\\[$row\\\].g_col\\\[$column\\\].g_64x64.u_macro"
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    [$block findInst [string map {\\ {}} $name]] setPlacementStatus LOCKED
  }
}
