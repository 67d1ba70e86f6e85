# Payload macro placement of the A/B matcher, sourced by the flow before the macro placer.
#
# The 64 register file macros have every signal pin on one long edge. Left to the macro placer, they were
# packed with that edge 2 to 5 um from the next macro, and nearly every router violation lay at those edges.
# We stand them in eight stacks of eight instead. Two stacks go back to back, so the pins of each face a
# channel of standard cells. Each payload column keeps to its own half of the core.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]

set macro_width 8.36
set macro_pitch 33.75
set site_width 0.054
set row_height 0.27
set edge_channel 25.0
set inner_channel 30.0
set back_gap 1.0
set bottom_margin 10.0
set pair_width [expr {2 * $macro_width + $back_gap}]

proc on_grid {value step} {
  return [expr {round($value / $step) * $step}]
}

for {set stack 0} {$stack < 8} {incr stack} {
  set pair [expr {$stack / 2}]
  set right [expr {$stack % 2}]
  set column [expr {$stack / 4}]
  set x [expr {$core_x + $edge_channel + $pair * ($pair_width + $inner_channel)}]
  if {$right} {
    set x [expr {$x + $macro_width + $back_gap}]
    set orientation MY
  } else {
    set orientation R0
  }
  set x [on_grid $x $site_width]
  for {set level 0} {$level < 8} {incr level} {
    set row [expr {($stack % 4) * 8 + $level}]
    set y [on_grid [expr {$core_y + $bottom_margin + $level * $macro_pitch}] $row_height]
    set name "u_table.u_payload.g_macros.g_row\\\[$row\\\].g_col\\\[$column\\\].g_128x64.u_macro"
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  }
}
