# Loggerhead-TSU timing constraints, one core clock at 333 MHz.
# ASAP7's libraries work in picoseconds, so every figure here is in ps.

set clock_period 3000
set clock_port i_clk

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clock]

# Hold launches and captures on one edge, so period jitter drops out of it. Hold keeps 20 ps for skew
# and variation beyond the propagated clock tree. At 50 ps every short register-to-register path at the
# fast corner needed several delay buffers, and repair ran out of its buffer allowance.
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Port budgets. The neighbouring logic keeps 60% of the cycle at the most.
set io_max [expr {$clock_period * 0.4}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]

# Port minimum delays. In the chip every input is launched and every output captured by a flop on the same
# clock tree as ours, so an input cannot change before the tree's insertion delay plus a clock-to-Q, and an
# output must hold for the insertion delay plus a hold time. We take the insertion delay at a register clock
# pin of this unit's own tree, at each corner, rather than a fixed figure, because it grows with the unit and
# doubles from the fast to the slow corner. Routed layouts gave (the clock section of unit_figures.rpt; the
# first two under the earlier 50 ps port minimum, the others under a clock-to-Q of 34 and a hold time of 26):
#
#   unit                cells    insertion WC    insertion BC    clock-to-Q WC, BC   hold time WC, BC
#   lh_lane_route       3,253     71.0 - 81.7     38.7 - 45.5    74.3, 34.4          25.8, 13.9
#   lh_rec_dma_intake  45,561    161.6 - 189.2    95.4 - 117.5   72.6, 34.2          25.7, 13.9
#   lh_ts_tx           16,249    140.0 - 158.2     79.5 - 93.3     71.4, 32.9          27.9, 13.8
#   lh_servo           17,191    131.5 - 151.7     75.2 - 88.6     72.8, 34.2          28.9, 13.9
#
# lh_csr, lh_ptp_engine, lh_rec_dma_cpl and lh_msg_stamp lie between these. The clock-to-Q below is the
# smallest and the hold time the largest of them at either corner, rounded outwards to 1 ps.
set clock_to_q_min 32
set hold_time_max 29
#
# The reference is the first flop, else the first macro. A unit with no register at all is timed against the
# clock at its port.
set register_pins [all_registers -edge_triggered -clock_pins]
set reference [lindex $register_pins 0]
foreach pin $register_pins {
  if {[get_property $pin lib_pin_name] eq "CLK"} {
    set reference $pin
    break
  }
}
if {[llength $reference] > 0} {
  set reference_args [list -reference_pin $reference]
} else {
  set reference_args {}
}
set_input_delay -min $clock_to_q_min -clock core_clock {*}$reference_args $data_inputs
set_output_delay -min [expr {-$hold_time_max}] -clock core_clock {*}$reference_args [all_outputs]

# The external event pin is asynchronous and enters through the two-flop synchronizer, so no
# single-cycle path from it exists.
set event_ports [get_ports -quiet i_ext_event]
if {[llength $event_ports] > 0} {
  set_false_path -from $event_ports
}
