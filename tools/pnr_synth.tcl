# Synthesis settings for the layout flow, run before the design is linked
set_reset_inputs i_rst_n
