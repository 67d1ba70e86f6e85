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

# Port budgets: the neighbouring logic keeps 60% of the cycle at the most and 50 ps at the least
set io_max [expr {$clock_period * 0.4}]
set io_min 50

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The external event pin is asynchronous and enters through the two-flop synchronizer, so no
# single-cycle path from it exists.
set event_ports [get_ports -quiet i_ext_event]
if {[llength $event_ports] > 0} {
  set_false_path -from $event_ports
}
