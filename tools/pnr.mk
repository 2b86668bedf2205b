# Place and route: the router runs the stock OpenROAD-flow-scripts as its OPENROAD_EXE.
LAYPNR ?= laypnr
LAYPNR_EXE := $(shell command -v $(LAYPNR))

# Port delays on the virtual clocks follow the clock tree once it is built, as the neighbour's
# registers on the same tree would. The router keeps that setting in the design database from
# the synthesis stage on, and the modes of the corners (syn/pnr_modes.tcl) set it again in each
# of them.
TOOL_PNR_VARS = OPENROAD_EXE=$(LAYPNR_EXE) POST_SYNTH_TCL=$(abspath tools/pnr_align.tcl) \
  WT_PORT_CLOCKS_TCL=$(abspath tools/pnr_align.tcl)

# A missing router fails the step rather than letting the flow fall back to another one.
TOOL_PNR_CHECK = test -x "$(LAYPNR_EXE)" || { echo "FAIL pnr: router $(LAYPNR) not found"; exit 1; }
