# Layout of one unit: synthesis with the flow's variables, the stock flow on the router, and equivalence
# of the routed netlist. $(call PNR_UNIT_CMD,top,output folder,cores,parameters)
PNR_UNIT_CMD = tools/pnr_unit.sh --top $(1) --out $(2) --cores $(3) --params '$(4)'
