PNR_TOOL := laypnr

# the stock OpenROAD flow, with laypnr in place of openroad
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR_TOOL))

# opens, dead ends and loops in the routed metal, counted by laypnr's own check
PNR_WIRING = $(PNR_TOOL) -exit tools/pnr_wiring.tcl
