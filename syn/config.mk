# OpenROAD flow configuration for Loggerhead-TSU on ASAP7.
# The caller sets LH_ROOT (the repository root) and LH_NETLIST (the synthesized netlist), and may set
# LH_TOP to lay out one unit of the design on its own.

export PLATFORM = asap7
export DESIGN_NAME = $(if $(LH_TOP),$(LH_TOP),lh_tsu)
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Synthesis runs before the flow, which starts from its netlist
export SYNTH_NETLIST_FILES = $(LH_NETLIST)
export VERILOG_FILES = $(LH_NETLIST)
export SDC_FILE = $(LH_ROOT)/syn/constraints.sdc

# Register file macros behind the RAM wrapper
REGFILES = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, with the macros' views at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Hold margin at the fast corner, in ps
export HOLD_SLACK_MARGIN ?= 10
