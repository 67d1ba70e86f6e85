# Read after constraints.sdc by the whole-design synthesis and the gate-level netlist only.

# Before placement the reset is one unbuffered net from its port to every flop and to the reset gating of the
# valid outputs, and the synthesis estimate times it as a single data path across the whole block. The chip
# buffers that net as a tree of its own, so we leave it out here. The routed units keep it timed and report it.
set_false_path -from [get_ports i_rst_n]
