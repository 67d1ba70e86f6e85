# OpenROAD flow configuration for Loggerhead-TSU on ASAP7.
# The caller sets LH_ROOT (the repository root) and LH_FILES (the top file list), and may set LH_TOP and
# LH_PARAMS to lay out one unit of the design on its own at given parameters.

export PLATFORM = asap7
export DESIGN_NAME = $(if $(LH_TOP),$(LH_TOP),lh_tsu)
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources from the nested file lists, paths relative to the repository root
lh_entries = $(shell sed -e 's/^-f[[:space:]]*/@/' $(1))
lh_expand = $(foreach entry,$(call lh_entries,$(1)),$(if $(filter @%,$(entry)),$(call lh_expand,$(LH_ROOT)/$(entry:@%=%)),$(LH_ROOT)/$(entry)))
export VERILOG_FILES = $(call lh_expand,$(LH_ROOT)/$(if $(LH_FILES),$(LH_FILES),rtl/lh_tsu.f))
export VERILOG_DEFINES = -DSYNTHESIS
export VERILOG_TOP_PARAMS = $(LH_PARAMS)
export SDC_FILE = $(LH_ROOT)/syn/constraints.sdc

# Register file macros behind the RAM wrapper
REGFILES = fakeregfile_32x46 fakeregfile_64x64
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

# The register block has 8,882 port bits, which do not fit around a die sized for its cells. Pins take
# every track and the core is drawn larger.
ifeq ($(DESIGN_NAME),lh_csr)
export CORE_UTILIZATION = 20
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The matcher's 128 payload macros are stood in stacks by a placement script, with channels of standard
# cells in front of their pins, so the core is drawn to fit them.
ifeq ($(DESIGN_NAME),lh_ab_match)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 396 269
export CORE_AREA = 2 2 394 267
export MACRO_PLACEMENT_TCL = $(LH_ROOT)/syn/lh_ab_match_macros.tcl
endif

# Hold margin in ps. Repair with 10 ps left hold paths up to 8 ps short once the routed
# parasitics were in, so the margin is wider.
export HOLD_SLACK_MARGIN ?= 20

# Figures for the layout table, written after the flow's own final report
export POST_FINAL_REPORT_TCL = $(LH_ROOT)/syn/unit_report.tcl
