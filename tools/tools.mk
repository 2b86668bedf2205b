# Tool commands of the flow. Everything that names the vendor tools stays in this folder.

GATESYN ?= gatesyn
POPPY ?= poppy

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# elab: the whole design, refusing latches, loops, undriven and multiply driven nets
TOOL_ELAB = $(GATESYN) lint --top wt_top --rules chip --no-latches -f $(RTL_F)

# synth: one top at the slow corner, timing report in the build folder
TOOL_SYNTH = $(GATESYN) tools/synth.tcl

# simulation of one testbench file list: $(1) file list, $(2) top, $(3) seed
TOOL_SIM = $(POPPY) sim -f $(1) --top $(2) --seed $(3)
