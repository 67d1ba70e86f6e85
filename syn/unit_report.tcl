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

# Clock insertion delay at the register clock pins, and clock-to-output and hold time of the flops, at each
# corner: the figures that the port minimum delays in the constraints are taken from
proc corner_values {text corner_index} {
  set values {}
  foreach {match delays} [regexp -all -inline {[v^] -> [v^] (\S+)} $text] {
    set fields [split $delays :]
    lappend values [lindex $fields [expr {2 * $corner_index}]] [lindex $fields [expr {2 * $corner_index + 1}]]
  }
  return $values
}
set latency_report [open $::env(REPORTS_DIR)/clock_latency.rpt w]
puts $figures "section clock"
set corner_index 0
foreach corner {WC BC} {
  with_output_to_variable latency { report_clock_latency -corner $corner -digits 2 }
  puts $latency_report "corner $corner\n$latency"
  # The registers take the rising edge, so only the rise block counts
  set early {}
  set late {}
  set rise_block ""
  regexp {rise -> rise(.*?)(fall -> fall|$)} $latency match rise_block
  foreach {match low high} [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $rise_block] {
    lappend early $low
    lappend late $high
  }
  set clock_to_q {}
  set hold {}
  # Clock-to-Q and hold time of the flops alone, since a macro does not stand for a neighbour
  foreach clock_pin [all_registers -clock_pins] {
    if {[get_property $clock_pin lib_pin_name] ne "CLK"} {
      continue
    }
    set inst [get_cells -of_objects $clock_pin]
    foreach out_pin [get_pins -quiet -of_objects $inst -filter "direction==output"] {
      with_output_to_variable arcs { report_edges -from $clock_pin -to $out_pin }
      lappend clock_to_q {*}[corner_values $arcs $corner_index]
    }
    foreach data_pin [get_pins -quiet -of_objects $inst -filter "direction==input"] {
      if {$data_pin eq $clock_pin} {
        continue
      }
      with_output_to_variable arcs { report_edges -from $clock_pin -to $data_pin }
      if {[regexp {hold\n((?:\s+[v^] -> [v^] \S+\n?)+)} $arcs match hold_arcs]} {
        lappend hold {*}[corner_values $hold_arcs $corner_index]
      }
    }
  }
  if {[llength $early] == 0 || [llength $clock_to_q] == 0 || [llength $hold] == 0} {
    puts $figures "insertion $corner none"
  } else {
    puts $figures [format "insertion %s %.2f %.2f" $corner [tcl::mathfunc::min {*}$early] \
      [tcl::mathfunc::max {*}$late]]
    puts $figures [format "clock_to_q %s %.2f" $corner [tcl::mathfunc::min {*}$clock_to_q]]
    puts $figures [format "hold_time %s %.2f" $corner [tcl::mathfunc::max {*}$hold]]
  }
  incr corner_index
}
close $latency_report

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
