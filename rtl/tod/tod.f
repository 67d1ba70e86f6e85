rtl/tod/lh_tod_less.sv
rtl/tod/lh_tod_step.sv
rtl/tod/lh_tod_counter.sv
rtl/tod/lh_tod_elapsed.sv
rtl/tod/lh_tod.sv
