# Layout figures of one unit for the layout table, run after the flow's final report
set figures [open $::env(REPORTS_DIR)/unit_figures.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and area, physical-only cells left out
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $figures "section cells"
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures [format "area %.2f" $area]
puts $figures [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# Signal nets with pins to join but no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $figures "section routing"
puts $figures "unrouted $unrouted"

# Worst slack of each check at each corner, from the extracted parasitics
proc worst_slack_at {corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [sta::format_time [[lindex $paths 0] slack] 2]
}
puts $figures "section timing"
foreach corner {WC BC} {
  puts $figures "setup $corner [worst_slack_at $corner max]"
  puts $figures "hold $corner [worst_slack_at $corner min]"
}

# Reset input to the register interface's ready outputs, the reset net buffered by the flow
set ready_ports [get_ports -quiet {o_csr_awready o_csr_wready o_csr_arready}]
puts $figures "section reset"
if {[llength $ready_ports] > 0} {
  set reset_net [get_nets -of_objects [get_ports i_rst_n]]
  puts $figures "reset_loads [llength [get_pins -of_objects $reset_net -filter direction==input]]"
  set paths [find_timing_paths -from [get_ports i_rst_n] -to $ready_ports -path_delay max -corner WC]
  if {[llength $paths] == 0} {
    puts $figures "reset_to_ready none"
  } else {
    puts $figures "reset_to_ready [sta::format_time [[lindex $paths 0] slack] 2]"
  }
  report_checks -from [get_ports i_rst_n] -to $ready_ports -path_delay max -corner WC \
    -fields {fanout cap slew} > $::env(REPORTS_DIR)/reset_to_ready.rpt
} else {
  puts $figures "reset_to_ready absent"
}
close $figures
