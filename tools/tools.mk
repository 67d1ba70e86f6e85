# Commands of the simulator, synthesis, router and equivalence tools, included by the Makefile.
# Nothing outside tools/ names these tools or holds their options.

SIM_TOOL   := poppy
SYN_TOOL   := gatesyn
PNR_TOOL   := laypnr
EQUIV_TOOL := eqcheck

# One cocotb suite at one seed: tools/sim_cocotb.sh --suite S --top T --dut M --seed N --modules 'm..'
# --dir D --out O -- files..
SIM_COCOTB := tools/sim_cocotb.sh

# Whole-design structural check: latches, combinational loops, undriven and multiply driven nets.
# The macros stay black boxes, declared by their simulation models.
# $(call ELAB_CMD,top,file list)
ELAB_CMD = $(SYN_TOOL) lint --top $(1) --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--blackbox $(basename $(notdir $(model))) --ours $(model)) -f $(2)

# Fails on every warning or error of the structural check that tools/elab_waivers.txt does not waive
# $(ELAB_CHECK) log
ELAB_CHECK = $(PYTHON) tools/elab_check.py --waivers tools/elab_waivers.txt

# Synthesis at the slow corner with the register file macros' Liberty views.
# $(call SYNTH_CMD,top,output folder,sdc,file list[,second sdc read after the first])
SYNTH_CMD = $(SYN_TOOL) tools/synth.tcl $(1) $(2) $(3) $(4) $(5)

# Report of the worst paths grouped by unit, from the synthesis log
SYNTH_REPORT = $(PYTHON) tools/synth_units.py


TOOL_VERSIONS = $(SIM_TOOL) --version; $(SYN_TOOL) --version; $(PNR_TOOL) -version; $(EQUIV_TOOL) --version

include tools/pnr.mk
