# Tool commands of the flow. Everything that names the vendor tools stays in this folder.

GATESYN ?= gatesyn
POPPY ?= poppy

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# RAM macros behind the wrappers, after the standard cells (their Liberty files are in ns)
ASAP7_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,fakeram7_64x256.lib fakeram7_128x64.lib \
  fakeram7_256x32.lib fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib)
SYNTH_DEFINES = WT_ASAP7_MACROS

# cells that the platform's layout flow bars, barred in synthesis as well
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# elab: the whole design, refusing latches, loops, undriven and multiply driven nets. A read
# that can pass the end of an array (SV-276) is only a warning of the tool, so the log is
# searched for it and the step fails on one.
TOOL_ELAB = set -o pipefail; $(GATESYN) lint --top wt_top --rules chip --no-latches -f $(RTL_F) 2>&1 \
  | awk '{ print } /\[SV-276\]/ { refused = 1 } END { exit refused }'

# elab: combinational paths from the input ports to the output ports of the top $(1), as the text
# builds them. The run prints each path and the line "port paths of TOP: N", and exits 1 on any.
TOOL_PORT_PATHS = $(GATESYN) tools/port_paths.tcl $(1) $(RTL_F)

# synth: one top at the slow corner, reports in the build folder. The run record keeps the
# closing note on the layout estimate (field native).
# TOP names a unit to synthesize alone, into $(BUILD)/synth/$(TOP): its files are the packages,
# rtl/$(TOP)*.sv and the shared wrappers, and its constraints syn/$(TOP).sdc or else the
# line-clock budget of syn/wt_unit.sdc.
TOP ?= wt_top
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium
SYNTH_SHARED = rtl/wt_ram_sp.sv rtl/wt_ram_1r1w.sv rtl/wt_ram_2clk.sv rtl/wt_sync.sv \
  rtl/wt_rst_sync.sv $(wildcard rtl/wt_cdc_*.sv)
SYNTH_PACKAGES = rtl/wt_pkg.sv $(filter-out rtl/wt_pkg.sv,$(wildcard rtl/*_pkg.sv))
SYNTH_UNIT_FILES = $(SYNTH_PACKAGES) \
  $(sort $(filter-out $(SYNTH_PACKAGES),$(wildcard rtl/$(TOP)*.sv) $(SYNTH_SHARED) $(SYNTH_PARTS_$(TOP))))
SYNTH_UNIT_SDC = $(firstword $(wildcard syn/$(TOP).sdc) syn/wt_unit.sdc)
# SYNTH_PARAMETERS (NAME=VALUE ..) sets parameters of the unit, and SYNTH_RUN then names its folder.
# SYNTH_BLACKBOXES names modules of the unit that stay boxes, for a check of the logic around them.
SYNTH_PARAMETERS ?=
SYNTH_BLACKBOXES ?=
SYNTH_RUN ?= $(TOP)
SYNTH_UNIT = $(if $(filter-out wt_top,$(TOP)),-unit $(TOP) -unit_sdc $(SYNTH_UNIT_SDC) \
  -unit_files "$(SYNTH_UNIT_FILES)" -run_name $(SYNTH_RUN) $(addprefix -parameter ,$(SYNTH_PARAMETERS)) \
  $(addprefix -blackbox ,$(SYNTH_BLACKBOXES)))
SYNTH_RECORD = $(BUILD)/synth/$(SYNTH_RUN).run.json
# The whole design builds the buffer trees of data nets to 16 or more register and macro pins.
SYNTH_PIN_TREES ?= $(if $(filter wt_top,$(TOP)),16,0)
TOOL_SYNTH = $(GATESYN) --run-record $(SYNTH_RECORD) tools/synth.tcl -threads $(SYNTH_THREADS) \
  -pin_trees $(SYNTH_PIN_TREES) \
  -effort $(SYNTH_EFFORT) -dont_use "$(ASAP7_DONT_USE)" $(addprefix -define ,$(SYNTH_DEFINES)) \
  -macro_libs "$(ASAP7_MACRO_LIBS)" $(SYNTH_UNIT)

# simulation of one testbench file list: $(1) file list, $(2) top, $(3) seed
TOOL_SIM = $(POPPY) sim -f $(1) --top $(2) --seed $(3)

# top-level harness built by the simulator's Verilator interface (TOP_SIM=simulator)
TOOL_VERILATE = $(POPPY) verilate

# the top-level harness around the full-size netlist, with the build held to GATE_TOP_JOBS threads
TOOL_GATE_VERILATE = $(POPPY) verilate -j $(GATE_TOP_JOBS)

include tools/eqcheck.mk
include tools/pnr.mk
