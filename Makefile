SHELL := /bin/bash
.ONESHELL:
MAKEFLAGS += --output-sync=target
.DEFAULT_GOAL := ci

BUILD ?= build
RTL_F ?= rtl/wt_top.f
FLOW_HOME ?= /opt/orfs/flow
VERILATOR ?= verilator
SLANG ?= slang
SEED ?= 1

include tools/tools.mk

RTL_FILES := $(shell grep -v '^[#+]' $(RTL_F))

# LINT
# Every Verilator waiver, with its reason, is in rtl/wt_lint.vlt.
LINT_WAIVERS := --lint-only -Wall rtl/wt_lint.vlt

.PHONY: lint lint-verilator lint-slang
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) $(LINT_WAIVERS) --top-module wt_top -f $(RTL_F)

lint-slang:
	$(SLANG) --top wt_top -Werror -f $(RTL_F)

# ELAB
# The chip rules on the whole design, then no combinational path from an input port to an output
# port in the design, in any unit and in the slice and result buffers of the scan array, which are
# laid out alone. The scan array's feed (wt_scan_feed) is checked only inside wt_scan, because its
# window write alignment joins win_write to spread through logic alone.
PORT_PATH_TOPS := wt_top wt_time wt_rx wt_arb wt_norm wt_disp wt_scan wt_scan_slice wt_scan_result \
  wt_eq wt_rule wt_ord wt_csr wt_dma

.PHONY: elab
elab:
	mkdir -p $(BUILD)/elab
	$(TOOL_ELAB) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	cat $(BUILD)/elab/elab.log
	fail=0
	for top in $(PORT_PATH_TOPS); do
	  log=$(BUILD)/elab/port_paths_$$top.log
	  $(call TOOL_PORT_PATHS,$$top) > $$log 2>&1
	  if grep -q "^port paths of $$top: 0 " $$log; then
	    grep "^port paths of" $$log
	  else
	    grep "^port path" $$log || cat $$log
	    fail=1
	  fi
	done
	exit $$fail

# SYNTH
# modules of a unit whose files do not begin with the unit's name
SYNTH_PARTS_wt_scan_slice := rtl/wt_scan_engine.sv rtl/wt_scan_copy.sv
.PHONY: synth
synth:
	mkdir -p $(BUILD)/synth
	$(TOOL_SYNTH) wt_top $(RTL_F) syn/wt_top.sdc $(BUILD)/synth $(ASAP7_SLOW_LIBS)

# LAYOUT
# make pnr TOP=unit synthesizes the unit with the layout constraints of syn/wt_pnr.sdc, or joins
# the proved netlists of a unit checked by its parts (LAYOUT NETLISTS), and takes it through the
# stock flow with syn/config.mk to GDS, in $(BUILD)/pnr/unit. A second call only
# redoes the stages whose inputs changed. make pnr-report reads the reports of every unit laid out.
# PNR_PARAMETERS (NAME=VALUE ..) lays out the unit with other parameters, and PNR_RUN then names
# its folder, as for a gate-level testbench's configuration (make pnr TOP=wt_rx PNR_RUN=wt_rx_line1
# PNR_PARAMETERS=LINE=1). The scan array and the rule unit are laid out as their parts: the scan
# array's slice, feed and result buffers, and the rule unit's group and fire module.
PNR_UNITS := wt_time wt_rx wt_arb wt_norm wt_csr wt_eq wt_dma wt_disp wt_ord wt_scan_slice \
  wt_scan_result wt_scan_feed wt_rule_group wt_rule_fire
PNR_CORES ?= 3
PNR_RUN ?= $(TOP)
PNR_PARAMETERS ?=
PNR_ROOT = $(abspath $(BUILD))/pnr
PNR_DIR = $(PNR_ROOT)/$(PNR_RUN)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_NETLIST = $(PNR_DIR)/synth/$(if $(filter wt_top,$(TOP)),,$(TOP)/)$(TOP).v
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(TOP) WT_PNR_DIR=$(PNR_DIR) NUM_CORES=$(PNR_CORES) $(TOOL_PNR_VARS)

.PHONY: pnr pnr-report

# The rules of the netlist that the layout reads follow the part runs (LAYOUT NETLISTS).

# The flow copies the netlist in its synthesis stage, which it would redo on every call, so
# a copy that is up to date is kept with -o.
pnr: $(PNR_NETLIST)
	$(TOOL_PNR_CHECK)
	keep=
	if [ -f $(PNR_RESULTS)/1_2_yosys.sdc ] && ! [ $(PNR_RESULTS)/1_2_yosys.v -ot $(PNR_NETLIST) ]; then
	  keep="-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc"
	fi
	$(PNR_FLOW) $$keep finish

pnr-report:
	python3 syn/pnr_report.py $(PNR_ROOT) $(PNR_UNITS)

# make pnr-netlist TOP=unit writes the final netlist of a finished layout again with its
# physical-only cells (tap, fill and decap cells), which the flow leaves out of 6_final.v, as
# 6_final.odb.v. The flow never rewrites an existing one, so it is removed first.
.PHONY: pnr-netlist
pnr-netlist:
	rm -f $(PNR_RESULTS)/6_final.odb.v
	$(TOOL_PNR_CHECK)
	$(PNR_FLOW) 6_final.odb.v
	test -s $(PNR_RESULTS)/6_final.odb.v

# make eqcheck-routed TOP=unit proves the routed netlist of a finished layout equal to the unit's
# RTL, on the reference and job that the layout's own synthesis left beside its netlist. A routed
# netlist older than that synthesis belongs to another netlist and fails. A layout with parameters
# is checked with the same PNR_RUN. The units of EQ_ROUTED_GATES, by default those checked by
# their parts, are proved equal to the netlist of the layout's synthesis instead, register by
# register. Where that netlist joins the part runs (PNR_JOINED), the check first requires the pass
# of the unit by its parts and that the netlist laid out is still the join of the part netlists
# that the pass is about, so that the chain runs from the RTL to the routed netlist.
PNR_SYNTH_DIR = $(patsubst %/,%,$(dir $(PNR_NETLIST)))
EQ_ROUTED_GATES ?= $(EQ_SPLIT)

.PHONY: eqcheck-routed
eqcheck-routed:
	mkdir -p $(BUILD)/eqcheck
	rm -f $(BUILD)/eqcheck/$(PNR_RUN)_routed.txt
	if ! [ -f $(PNR_RESULTS)/6_final.v ] || [ $(PNR_RESULTS)/6_final.v -ot $(PNR_NETLIST) ]; then
	  echo "$(TOP) routed: no routed netlist of the current synthesis" | tee $(BUILD)/eqcheck/$(PNR_RUN)_routed.txt
	  exit 1
	fi
	if [ -n "$(PNR_JOINED)" ]; then
	  $(MAKE) --no-print-directory eqcheck-parts-$(TOP) \
	    || { echo "$(TOP) routed: the parts of the netlist laid out do not pass" | tee $(BUILD)/eqcheck/$(PNR_RUN)_routed.txt; exit 1; }
	  ( $(call PNR_JOIN,$(TOP)) ) | cmp -s - $(PNR_NETLIST) \
	    || { echo "$(TOP) routed: the netlist laid out is not the join of the part runs" | tee $(BUILD)/eqcheck/$(PNR_RUN)_routed.txt; exit 1; }
	fi
	$(call $(if $(filter $(TOP),$(EQ_ROUTED_GATES)),TOOL_EQCHECK_GATES,TOOL_EQCHECK_ROUTED),$(PNR_SYNTH_DIR),$(PNR_RESULTS)/6_final.v,$(or $(EQ_BUDGET_$(TOP)),$(EQ_BUDGET)),$(BUILD)/eqcheck/$(PNR_RUN)_routed.txt,$(EQ_RSS_GB_$(TOP)))

# TESTS
# Each test is a self-checking testbench that ends with a PASS or FAIL line.
TB_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -O2 --build-jobs 4 -Irtl

# sets COV_FLAGS and COV_FILE, which the test rules below and dv/top.mk read
include dv/coverage.mk
include dv/tests.mk

TEST_PASS := $(addprefix $(BUILD)/test/,$(addsuffix .pass,$(TESTS)))

.PHONY: test scan-test scan-test-macro top-test
test: $(TEST_PASS) scan-test top-test
	@echo "tests passed: $(words $(TESTS))"
	@for t in $(KNOWN_FAIL); do
	  if [ -f $(BUILD)/test/$$t.fail ]; then echo "known issue, test still fails: $$t"; else echo "known issue test now passes: $$t"; fi
	done

# scan-core testbench, small and full array
# With coverage, the build flags and the data files come from dv/coverage/scan.mk.
scan-test:
	rm -f $(COV_DATA)/scan_*.dat
	$(MAKE) -f dv/scan/Makefile $(if $(COV_FLAGS),-f dv/coverage/scan.mk COV_DATA=$(abspath $(COV_DATA)) COV_STAMP=$(abspath $(COV_STAMP))) \
	  test BUILD=$(abspath $(BUILD))/scan SEED=$(SEED) || { rm -f $(COV_DATA)/scan_*.dat; exit 1; }

# the same on the RAM wrappers' macro branch, with the macro models of dv/macros
scan-test-macro:
	$(MAKE) -f dv/scan/Makefile test-macro BUILD=$(abspath $(BUILD))/scan SEED=$(SEED)

# top-level tests against the reference model; the failing ones are known issues of the README
include dv/top.mk
# top-level tests that pass and must keep passing; the others are known issues of the README
TOP_PASSING := uc1_directed uc1_random uc1_random2 uc1_errors uc1_line_reset uc1_host_reset uc1_tready \
  uc1_replay uc1_trunc uc1_wrap
TOP_PASSING += uc2_lines uc3_rules uc3_kill_reg uc4_reload uc4_image uc4_template uc4_map uc4_apply uc4_apply_settings uc4_apply_filter \
  uc6_stamps uc6_exact rst_line_order rst_host_traffic
TOP_PASSING += uc5_dma uc5_host_reset uc5_host_reset2 uc5_throughput uc5_image uc5_template uc5_capture
TOP_PASSING += uc5_fault_ur uc5_fault_malformed uc5_fault_poison uc5_fault_late uc5_fault_abort uc5_msix
TOP_PASSING += uc5_throughput_h2c1 uc5_throughput_c2h2 uc5_unaligned uc5_ready_low uc5_keep_error uc5_continuity
TOP_PASSING += uc2_rx_ready uc2_counter_carry uc2_line_idle rst_values
TOP_PASSING += uc5_h2c_restart uc5_h2c_restart_timeout uc5_h2c_restart_descriptor uc5_c2h_runclear uc5_c2h_runclear_ahead
TOP_PASSING += uc5_c2h_stream uc5_c2h_stream_800 uc5_c2h_stream_800_nowb uc5_h2c_stream uc5_h2c_stream_quota
TOP_PASSING += uc1_fcs_header_beat uc4_free_template uc4_free_rules uc1_story_age rst_template_clear uc1_drop_counters
TOP_KNOWN_FAIL := $(filter-out $(TOP_PASSING),$(TOP_TESTS))

# The top-level tests share one harness build and run side by side under make -j.
top-test: top-model $(addprefix top-,$(TOP_TESTS))

# $(1) test name, $(2) top module, $(3) sources, $(4) run arguments, $(5) test whose build it runs
define VTEST
ifeq ($(5),$(1))
$(BUILD)/test/$(1)/V$(2): $(3) $(RTL_F) $(wildcard rtl/*.sv) $(COV_STAMP)
	mkdir -p $(BUILD)/test/$(1)
	$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module $(2) -Mdir $(BUILD)/test/$(1) $(3) > $(BUILD)/test/$(1).build.log 2>&1 \
	  || { tail -40 $(BUILD)/test/$(1).build.log; exit 1; }
endif

$(BUILD)/test/$(1).pass: $(BUILD)/test/$(5)/V$(2)
	rm -f $(BUILD)/test/$(1).fail $(COV_DATA)/$(1).dat
	if $(BUILD)/test/$(5)/V$(2) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(call COV_FILE,$(1)) $(4) \
	  > $(BUILD)/test/$(1).log 2>&1 && grep -q '^PASS' $(BUILD)/test/$(1).log; then
	  touch $$@; tail -1 $(BUILD)/test/$(1).log
	else
	  tail -20 $(BUILD)/test/$(1).log; touch $(BUILD)/test/$(1).fail; rm -f $(COV_DATA)/$(1).dat
	  if [ -n "$(filter $(1),$(KNOWN_FAIL))" ]; then echo "known issue: $(1) fails"; touch $$@; else exit 1; fi
	fi
endef

# A test with BIN_<test> set runs the build of that test, which has the same top and sources.
$(foreach t,$(TESTS),$(eval $(call VTEST,$(t),$(TOP_$(t)),$(SRC_$(t)),$(ARGS_$(t)),$(or $(BIN_$(t)),$(t)))))

# FORMAL
include dv/formal.mk

# MODEL
.PHONY: model
MODELS := wt_dma_tags wt_dma_cpl_pipe

model:
	mkdir -p $(BUILD)/model
	for m in $(MODELS); do
	  rumur --threads $$(nproc) --deadlock-detection stuttering -o $(BUILD)/model/$$m.c model/$$m.m || exit 1
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread || exit 1
	  $(BUILD)/model/$$m || exit 1
	done

# MUTANTS
# Rows of units whose own tests pass. A survivor listed in MUTANT_KNOWN is a known issue of the
# README, and one in MUTANT_EQUIVALENT is proved equivalent (M16 by make formal-m16); neither
# fails the run.
MUTANT_IDS ?= $(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/mutants.tsv)
MUTANT_KNOWN := M14 M20
MUTANT_EQUIVALENT := M16
MUTANT_JOBS ?= 6

.PHONY: mutants
mutants:
	mkdir -p $(BUILD)/mutants
	printf '%s\n' $(MUTANT_IDS) | xargs -P $(MUTANT_JOBS) -I{} sh -c 'BUILD=$(abspath $(BUILD)) dv/mutants/run.sh {}' \
	  | sort | tee $(BUILD)/mutants/summary.txt
	fail=0
	while read -r id result rest; do
	  [ "$$result" = killed ] && continue
	  case " $(MUTANT_KNOWN) " in *" $$id "*) echo "known issue: $$id $$result"; continue ;; esac
	  case " $(MUTANT_EQUIVALENT) " in
	    *" $$id "*) echo "proved equivalent: $$id $$result"; [ "$$result" = survived ] || fail=1 ;;
	    *) fail=1 ;;
	  esac
	done < $(BUILD)/mutants/summary.txt
	echo "killed: $$(grep -c ' killed' $(BUILD)/mutants/summary.txt) of $(words $(MUTANT_IDS))"
	exit $$fail

# EQUIVALENCE
# Each unit's netlist against its RTL, outside CI. make eqcheck checks every unit and fails
# unless all pass; make eqcheck TOP=unit checks one. A unit whose run is missing or older than
# its sources is synthesized first. EQ_BUDGET is the wall budget of one unit in seconds and
# EQ_RSS_GB its memory budget in GB, and EQ_BUDGET_unit and EQ_RSS_GB_unit set them for one unit.
EQ_UNITS := wt_rx wt_arb wt_norm wt_disp wt_eq wt_rule wt_ord wt_time wt_csr wt_dma wt_scan wt_scan_feed
EQ_BUDGET ?= 1800
EQ_BUDGET_wt_scan ?= 5400
EQ_RSS_GB_wt_scan ?= 8
# the runs that the gate-level testbenches drive in place of the full-size unit
EQ_TB_RUNS := wt_rx_line1 wt_csr_tb
EQ_INPUT_wt_rx_line1 := $(BUILD)/synth/wt_rx_line1/wt_rx.v
EQ_INPUT_wt_csr_tb := $(BUILD)/synth/wt_csr_tb/wt_csr.v

# Units checked by their parts: each part alone against its RTL, with the parameters that the
# unit gives it, and the unit's own logic in a run (UNIT_boxed) that reads stand-ins in place of
# the parts. dv/eq/UNIT.mk names the part runs, the module of each and its parameters.
# dv/eq/standins.py writes the stand-ins and boxes into $(BUILD)/eq/UNIT from the RTL of the
# parts, so a change of a part's ports or parameter defaults needs no file to be written again. A
# stand-in has the part's parameters and ports, stops the run unless its parameters are those of
# one part run, and hands every port to that run's box. The unit passes only if every run passes
# and every box has exactly the ports of its part.
EQ_SPLIT := wt_ord wt_dma wt_rule
include $(EQ_SPLIT:%=dv/eq/%.mk)
EQ_PARTS = $(1)_boxed $(EQ_BOXES_$(1))
EQ_MODULE = $(or $(EQ_TOP_$(1)),$(1))
define EQ_BOXED
EQ_TOP_$(1)_boxed := $(1)
EQ_STANDINS_$(1) := $(sort $(foreach part,$(EQ_BOXES_$(1)),$(call EQ_MODULE,$(part))))
EQ_GENERATED_$(1) := $$(EQ_STANDINS_$(1):%=$(BUILD)/eq/$(1)/%.sv) $(EQ_BOXES_$(1):%=$(BUILD)/eq/$(1)/%_box.sv)
EQ_FILES_$(1)_boxed := $$(filter-out $$(EQ_STANDINS_$(1):%=rtl/%.sv),$(wildcard rtl/$(1)*.sv)) $$(EQ_GENERATED_$(1))
$$(EQ_GENERATED_$(1)) &: dv/eq/standins.py dv/eq/$(1).mk $$(EQ_STANDINS_$(1):%=rtl/%.sv)
	python3 dv/eq/standins.py $(BUILD)/eq/$(1) \
	  $(foreach part,$(EQ_BOXES_$(1)),"$(strip $(part) $(call EQ_MODULE,$(part)) $(EQ_PARAMS_$(part)))")
EQ_BLACKBOXES_$(1)_boxed := $(EQ_BOXES_$(1):%=%_box)
$(foreach part,$(1)_boxed $(EQ_BOXES_$(1)),EQ_UNIT_OF_$(part) := $(1)
)
$(foreach part,$(EQ_BOXES_$(1)),EQ_FILES_$(part) := $(wildcard rtl/$(1)*.sv)
)
endef
$(foreach u,$(EQ_SPLIT),$(eval $(call EQ_BOXED,$(u))))
# what a part run gives synthesis in place of the unit's defaults
EQ_SYNTH = $(if $(EQ_FILES_$(1)),SYNTH_UNIT_FILES="$(SYNTH_PACKAGES) $(sort $(filter-out $(SYNTH_PACKAGES),\
  $(EQ_FILES_$(1)) $(SYNTH_SHARED)))" SYNTH_UNIT_SDC=$(call EQ_SDC,$(1)) SYNTH_PARAMETERS="$(EQ_PARAMS_$(1))" \
  SYNTH_BLACKBOXES="$(EQ_BLACKBOXES_$(1))",SYNTH_PARAMETERS=)
EQ_SDC = $(firstword $(wildcard syn/$(or $(EQ_UNIT_OF_$(1)),$(1)).sdc) syn/wt_unit.sdc)

EQ_EXPAND = $(foreach u,$(1),$(if $(filter $(EQ_SPLIT),$(u)),$(call EQ_PARTS,$(u)),$(u)))
EQ_RUN_UNITS = $(if $(filter wt_top,$(TOP)),$(EQ_UNITS) $(EQ_TB_RUNS),$(TOP))

.PHONY: eqcheck
eqcheck:
	mkdir -p $(BUILD)/eqcheck
	fail=0
	for unit in $(call EQ_EXPAND,$(EQ_RUN_UNITS)); do
	  rm -f $(BUILD)/eqcheck/$$unit.txt
	  $(MAKE) --no-print-directory eqcheck-$$unit > $(BUILD)/eqcheck/$$unit.make.log 2>&1
	  cat $(BUILD)/eqcheck/$$unit.txt 2>/dev/null \
	    || echo "$$unit: no result, the synthesis failed (see $(BUILD)/synth/$$unit.log)"
	  grep -q ': pass ' $(BUILD)/eqcheck/$$unit.txt 2>/dev/null || fail=1
	done
	for unit in $(filter $(EQ_SPLIT),$(EQ_RUN_UNITS)); do
	  $(MAKE) --no-print-directory eqcheck-parts-$$unit || fail=1
	done
	exit $$fail

# $(1) unit, part or run of EQ_TB_RUNS, which the gate-level rules synthesize
define EQ_UNIT
ifeq ($(EQ_INPUT_$(1)),)
$(BUILD)/synth/$(1)/eq.yaml: $(SYNTH_PACKAGES) $(SYNTH_SHARED) $(or $(EQ_FILES_$(1)),$(wildcard rtl/$(1)*.sv)) \
  $(call EQ_SDC,$(1)) tools/synth.tcl $(if $(EQ_FILES_$(1)),dv/eq/$(EQ_UNIT_OF_$(1)).mk)
	mkdir -p $(BUILD)/synth
	$(MAKE) --no-print-directory synth TOP=$(call EQ_MODULE,$(1)) SYNTH_RUN=$(1) $(call EQ_SYNTH,$(1)) \
	  > $(BUILD)/synth/$(1).log 2>&1 || { tail -20 $(BUILD)/synth/$(1).log; exit 1; }
endif

.PHONY: eqcheck-$(1)
eqcheck-$(1): $(or $(EQ_INPUT_$(1)),$(BUILD)/synth/$(1)/eq.yaml)
	mkdir -p $(BUILD)/eqcheck
	rm -f $(BUILD)/eqcheck/$(1).txt
	$$(call TOOL_EQCHECK,$(BUILD)/synth/$(1),$(or $(EQ_BUDGET_$(1)),$(EQ_BUDGET)),$(BUILD)/eqcheck/$(1).txt,$(EQ_RSS_GB_$(1))) || true
endef
$(foreach u,$(sort $(EQ_UNITS) $(EQ_TB_RUNS) $(EQ_RUN_UNITS) $(call EQ_EXPAND,$(EQ_SPLIT))),$(eval $(call EQ_UNIT,$(u))))

# The verdict of a unit checked by its parts, from the verdicts of its runs, each newer than a
# run that is up to date with its sources, and the pins of each box against its part's ports.
# The line of every run is printed above that of the unit.
define EQ_SPLIT_UNIT
.PHONY: eqcheck-parts-$(1)
eqcheck-parts-$(1):
	mkdir -p $(BUILD)/eqcheck
	rm -f $(BUILD)/eqcheck/$(1).txt
	failed=
	for part in $(call EQ_PARTS,$(1)); do
	  result=$(BUILD)/eqcheck/$$$$part.txt
	  echo "  $$$$(cat $$$$result 2>/dev/null || echo "$$$$part: no result")"
	  if ! grep -q ': pass ' $$$$result 2>/dev/null; then failed="$$$$failed $$$$part"
	  elif ! $(MAKE) -q $(BUILD)/synth/$$$$part/eq.yaml || [ $$$$result -ot $(BUILD)/synth/$$$$part/eq.yaml ]; then
	    failed="$$$$failed $$$$part(older than its sources)"
	  fi
	done
	for pair in $(foreach part,$(EQ_BOXES_$(1)),$(part):$(call EQ_MODULE,$(part))); do
	  part=$$$${pair%:*}; module=$$$${pair#*:}
	  $$(call TOOL_EQ_BOX_PINS,$(BUILD)/synth/$(1)_boxed,$$$${part}_box,$(BUILD)/synth/$$$$part,$$$$module) \
	    || failed="$$$$failed $$$$part(pins)"
	done
	if [ -z "$$$$failed" ]; then verdict="pass by its parts $(call EQ_PARTS,$(1))"
	else verdict="no pass, by its parts:$$$$failed"; fi
	echo "$(1): $$$$verdict" | tee $(BUILD)/eqcheck/$(1).txt
	[ -z "$$$$failed" ]
endef
$(foreach u,$(EQ_SPLIT),$(eval $(call EQ_SPLIT_UNIT,$(u))))

# LAYOUT NETLISTS
# A unit is laid out as synthesized flat under syn/wt_pnr.sdc, except a unit checked by its parts
# and laid out without PNR_PARAMETERS. That one is laid out as the netlists that make eqcheck
# proves, kept apart: the netlist of the boxed run with each box RUN_box replaced by the module
# RUN, and the netlist of every part run with its module renamed RUN, because two runs of one part
# share the part's name. The part runs keep the constraints of their check, and the layout times
# and repairs the joined design under syn/wt_pnr.sdc. Beside the netlist go its copy in eq/, the
# boxes of the runs other than those of the parts in eq/ref.v.boxes (the RAM macros are cells of
# the libraries) and, in eq.yaml, the tops, libraries and clocks of the boxed run's job, which the
# gate form of make eqcheck-routed reads.
PNR_JOINED = $(if $(PNR_PARAMETERS),,$(filter $(EQ_SPLIT),$(TOP)))

# $(1) unit: the joined netlist on standard output. Fails where a part run's netlist holds other
# than one module.
PNR_JOIN = boxes="$(EQ_BOXES_$(1))"; \
  sed -E "s/^  ($${boxes// /|})_box /  \1 /" $(BUILD)/synth/$(1)_boxed/eq/$(1).v; \
  for pair in $(foreach part,$(EQ_BOXES_$(1)),$(part):$(call EQ_MODULE,$(part))); do \
    run=$${pair%:*}; module=$${pair\#*:}; netlist=$(BUILD)/synth/$$run/eq/$$module.v; \
    [ "$$(grep -c '^module ' $$netlist)" = 1 ] || { echo "$$netlist: not one module" >&2; exit 1; }; \
    sed -E "s/^module $$module\(/module $$run(/" $$netlist; \
  done

ifeq ($(PNR_JOINED),)
$(PNR_NETLIST): $(RTL_FILES) $(RTL_F) syn/wt_pnr.sdc
	DESIGN_NAME=$(TOP) $(MAKE) --no-print-directory synth TOP=$(TOP) BUILD=$(PNR_DIR) \
	  SYNTH_THREADS=$(PNR_CORES) SYNTH_UNIT_SDC=syn/wt_pnr.sdc SYNTH_UNIT_FILES="$(RTL_FILES)" \
	  SYNTH_PARAMETERS="$(PNR_PARAMETERS)"
else
$(PNR_NETLIST): $(foreach run,$(call EQ_PARTS,$(TOP)),$(BUILD)/synth/$(run)/eq.yaml)
	mkdir -p $(@D)/eq
	( $(call PNR_JOIN,$(TOP)) ) > $@.tmp || exit 1
	for run in $(EQ_BOXES_$(TOP)); do
	  grep -qE "^  $$run " $@.tmp || { echo "$(TOP): no instance of the part run $$run"; exit 1; }
	done
	if grep -qE '^  [A-Za-z0-9_]+_box ' $@.tmp; then echo "$(TOP): a box of no part run is left"; exit 1; fi
	cat $(foreach run,$(call EQ_PARTS,$(TOP)),$(BUILD)/synth/$(run)/eq/ref.v.boxes) \
	  | awk '/^\(\* blackbox \*\)/ { attribute = $$0; next } \
	    /^module / { name = $$2; sub(/\(.*/, "", name); keep = !(name in seen) && name !~ /_box$$/; seen[name] = 1; \
	      if (keep && attribute != "") print attribute; attribute = "" } \
	    keep { print } /^endmodule/ { keep = 0 }' > $(@D)/eq/ref.v.boxes
	grep -E '^(verilog_design[12]_top|liberty_files|clock|control_rule):' $(BUILD)/synth/$(TOP)_boxed/eq.yaml \
	  > $(@D)/eq.yaml
	cp $@.tmp $(@D)/eq/$(TOP).v
	mv $@.tmp $@
	echo "$(TOP): laid out as the netlists of $(call EQ_PARTS,$(TOP)), $$(grep -c '^module ' $@) modules"
endif

# GATE-LEVEL SIMULATION
# Each unit testbench drives its unit's netlist from X, on the platform's cell models and the
# RAM macro models. A testbench that sets parameters other than the full-size synthesis drives a
# netlist synthesized with its own (the run named in GATE_RUNS_unit). The netlist copy declares
# the parameters that the testbench sets, and stops the run where they differ from those of
# the synthesis.
GATE_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MACROS := $(wildcard dv/macros/fake*.sv)
GATE_UNITS := wt_rx wt_arb wt_norm wt_dispeq wt_rule wt_ord wt_time wt_csr wt_dma
# wt_disp and wt_eq share one testbench
GATE_RUN_UNITS = $(if $(filter wt_top,$(TOP)),$(GATE_UNITS),$(if $(filter wt_disp wt_eq,$(TOP)),wt_dispeq,$(TOP)))
GATE_CFG := parameter wt_pkg::wt_cfg_t CFG = wt_pkg::WT_CFG_FULL;
GATE_CFG_CHECK := initial if (CFG != wt_pkg::WT_CFG_FULL) $$fatal(1, "netlist synthesized for WT_CFG_FULL");

# netlist runs of each testbench, as RUN:UNIT:MODULE:PARAMETERS (SYNTH_PARAMETERS of the run)
GATE_RUNS_wt_rx := wt_rx:wt_rx:wt_rx__line0: wt_rx_line1:wt_rx:wt_rx__line1:LINE=1
GATE_RUNS_wt_arb := wt_arb:wt_arb:wt_arb:
GATE_RUNS_wt_norm := wt_norm:wt_norm:wt_norm:
GATE_RUNS_wt_dispeq := wt_disp:wt_disp:wt_disp: wt_eq:wt_eq:wt_eq:
GATE_RUNS_wt_rule := wt_rule:wt_rule:wt_rule:
GATE_RUNS_wt_ord := wt_ord:wt_ord:wt_ord:
GATE_RUNS_wt_time := wt_time:wt_time:wt_time:
GATE_RUNS_wt_csr := wt_csr_tb:wt_csr:wt_csr__netlist:COUNT_SOURCES=3,EVENT_SOURCES=3
GATE_RUNS_wt_dma := wt_dma:wt_dma:wt_dma:
# declarations added to each netlist copy, by run
GATE_DECL_wt_disp := $(GATE_CFG) $(GATE_CFG_CHECK)
GATE_DECL_wt_eq := $(GATE_CFG) $(GATE_CFG_CHECK)
GATE_DECL_wt_rule := $(GATE_CFG) $(GATE_CFG_CHECK)
GATE_DECL_wt_ord := $(GATE_CFG) $(GATE_CFG_CHECK)
# wrappers that pick a netlist by parameter, or give the testbench a register it probes
GATE_WRAP_wt_rx := dv/gate/wt_rx.sv
GATE_WRAP_wt_csr := dv/gate/wt_csr.sv

GATE_KNOWN_FAIL :=
GATE_ROUTED_KNOWN_FAIL :=

# $(1) target, $(2) folder, $(3) units that are known to fail
define GATE_ALL
.PHONY: $(1)
$(1):
	mkdir -p $(2)
	fail=0
	for unit in $$(GATE_RUN_UNITS); do
	  rm -f $(2)/$$$$unit.txt $(2)/$$$$unit.xflops
	  $$(MAKE) --no-print-directory $(1)-$$$$unit > $(2)/$$$$unit.make.log 2>&1
	  cat $(2)/$$$$unit.txt 2>/dev/null || { echo "$$$$unit: no result, see $(2)/$$$$unit.make.log"; grep -h '^wt_.*: ' $(2)/$$$$unit.make.log; }
	  head -1 $(2)/$$$$unit.xflops 2>/dev/null
	  if ! grep -q ': PASS' $(2)/$$$$unit.txt 2>/dev/null; then
	    case " $(3) " in
	      *" $$$$unit "*) echo "known issue: $$$$unit fails" ;;
	      *) fail=1 ;;
	    esac
	  fi
	done
	exit $$$$fail
endef
$(eval $(call GATE_ALL,gate-sim,$(BUILD)/gate,$(GATE_KNOWN_FAIL)))
$(eval $(call GATE_ALL,gate-routed,$(BUILD)/gate-routed,$(GATE_ROUTED_KNOWN_FAIL)))

# copy of a netlist with the module renamed and the declarations of the run: $(1) module, $(2) run
GATE_COPY = awk -v name=$(1) -v decl='$(GATE_DECL_$(2))' \
  '!done && /^module / { sub(/^module [A-Za-z0-9_]+/, "module " name); header = 1 }; { print }; \
  header && /\);$$/ { header = 0; done = 1; if (decl != "") print "  " decl }'

# $(1) run, $(2) unit, $(3) module name in the copy, $(4) parameters of the run
define GATE_NETLIST
$(BUILD)/synth/$(1)/$(2).v: $(SYNTH_PACKAGES) $(SYNTH_SHARED) $(wildcard rtl/$(2)*.sv) tools/synth.tcl
	mkdir -p $(BUILD)/synth
	$(MAKE) --no-print-directory synth TOP=$(2) SYNTH_RUN=$(1) SYNTH_PARAMETERS="$(subst $(comma), ,$(4))" \
	  > $(BUILD)/synth/$(1).log 2>&1 || { tail -20 $(BUILD)/synth/$(1).log; exit 1; }

$(BUILD)/gate/$(1).v: $(BUILD)/synth/$(1)/$(2).v
	mkdir -p $(BUILD)/gate
	$$(call GATE_COPY,$(3),$(1)) $$< > $$@
endef
comma := ,
GATE_RUN_LIST := $(sort $(foreach u,$(GATE_UNITS),$(GATE_RUNS_$(u))))
GATE_RUN_FIELD = $(word $(1),$(subst :, ,$(2)))
$(foreach r,$(GATE_RUN_LIST),$(eval $(call GATE_NETLIST,$(call GATE_RUN_FIELD,1,$(r)),$(call GATE_RUN_FIELD,2,$(r)),$(call GATE_RUN_FIELD,3,$(r)),$(call GATE_RUN_FIELD,4,$(r)))))

# ROUTED NETLISTS
# make gate-routed TOP=unit runs the same testbench on the final netlist of each run's layout,
# which make pnr leaves in $(BUILD)/pnr/RUN (a run with parameters is laid out with PNR_RUN and
# PNR_PARAMETERS). That netlist adds the buffers, tie cells and resized cells of the layout. The
# copy is taken from the form that make pnr-netlist writes, with the tap, fill and decap cells,
# which must equal 6_final.v once those cells are left out. The layout is never started from
# here, since it takes far longer than the run. A run without a routed netlist, or with one older
# than its own synthesis or the unit's sources, fails.
GATE_PHYSICAL_CELLS := '^ (TAPCELL|FILLER|DECAP)[A-Za-z0-9]*_ASAP7_75t_R '

define GATE_ROUTED_NETLIST
$(PNR_ROOT)/$(1)/results/asap7/$(2)/base/6_final.v:
	echo "$(1): no routed netlist, run make pnr TOP=$(2)$(if $(4), PNR_RUN=$(1) PNR_PARAMETERS=\"$(subst $(comma), ,$(4))\")"
	exit 1

$(BUILD)/gate-routed/$(1).v: $(PNR_ROOT)/$(1)/results/asap7/$(2)/base/6_final.v $(SYNTH_PACKAGES) $(SYNTH_SHARED) \
  $(wildcard rtl/$(2)*.sv)
	mkdir -p $(BUILD)/gate-routed
	for source in $(PNR_ROOT)/$(1)/synth/$(2)/$(2).v $$(filter-out $$<,$$^); do
	  if ! [ -f $$$$source ] || ! [ $$$$source -ot $$< ]; then
	    echo "$(1): routed netlist older than $$$$source, run make pnr TOP=$(2)$(if $(4), PNR_RUN=$(1) PNR_PARAMETERS=\"$(subst $(comma), ,$(4))\") again"
	    exit 1
	  fi
	done
	$(MAKE) --no-print-directory pnr-netlist TOP=$(2) PNR_RUN=$(1) PNR_CORES=1 > $(BUILD)/gate-routed/$(1).netlist.log 2>&1 \
	  || { tail -20 $(BUILD)/gate-routed/$(1).netlist.log; exit 1; }
	physical=$$(<D)/6_final.odb.v
	grep -vE $(GATE_PHYSICAL_CELLS) $$$$physical | cmp -s - $$< \
	  || { echo "$(1): the netlist with the physical-only cells differs from 6_final.v"; exit 1; }
	echo "$(1): $$$$(grep -cE $(GATE_PHYSICAL_CELLS) $$$$physical) physical-only cells"
	$$(call GATE_COPY,$(3),$(1)) $$$$physical > $$@
endef
$(foreach r,$(GATE_RUN_LIST),$(eval $(call GATE_ROUTED_NETLIST,$(call GATE_RUN_FIELD,1,$(r)),$(call GATE_RUN_FIELD,2,$(r)),$(call GATE_RUN_FIELD,3,$(r)),$(call GATE_RUN_FIELD,4,$(r)))))

# A second, short run with the probe bound dumps the netlist eight clocks after the first reset
# release and ends. The flip-flops that then hold x are listed in FOLDER/UNIT.xflops. The reset of
# wt_csr's testbench counts as released when both of its resets are.
GATE_PROBE_RESET_wt_csr := rst_n && rst_host_n

# $(1) unit, $(2) test of dv/tests.mk, $(3) target, $(4) folder of the netlist copies and results,
# $(5) name of the netlist in the result line
define GATE_TEST
.PHONY: $(3)-$(1)
$(3)-$(1): $(foreach r,$(GATE_RUNS_$(1)),$(4)/$(firstword $(subst :, ,$(r))).v) $(GATE_WRAP_$(1))
	mkdir -p $(4)
	rm -f $(4)/$(1).txt $(4)/$(1).xflops
	echo 'bind $(TOP_$(2)) wt_flop_probe u_flop_probe (.clk(clk), .rst_n($(or $(GATE_PROBE_RESET_$(1)),rst_n)));' \
	  > $(4)/$(1)_probe.sv
	printf '%s\n' $(filter rtl/%_pkg.sv,$(SRC_$(2))) $(GATE_CELLS) $(GATE_MACROS) $(GATE_WRAP_$(1)) \
	  $(foreach r,$(GATE_RUNS_$(1)),$(4)/$(firstword $(subst :, ,$(r))).v) \
	  $(filter dv/unit/%.sv,$(SRC_$(2))) dv/gate/wt_flop_probe.sv $(4)/$(1)_probe.sv > $(4)/$(1).f
	start=$$$$(date +%s)
	failed=0
	if $(call TOOL_GATE_SIM,$(4)/$(1).f,$(TOP_$(2)),$(SEED)) $(ARGS_$(2)) \
	  > $(4)/$(1).log 2>&1 && grep -q '^PASS' $(4)/$(1).log; then
	  echo "$(1): PASS on the $(5), $$$$(( $$$$(date +%s) - start )) s" | tee $(4)/$(1).txt
	else
	  tail -20 $(4)/$(1).log
	  echo "$(1): FAIL on the $(5), $$$$(( $$$$(date +%s) - start )) s" | tee $(4)/$(1).txt
	  failed=1
	fi
	$(call TOOL_GATE_SIM,$(4)/$(1).f,$(TOP_$(2)),$(SEED)) $(ARGS_$(2)) +probe=$(4)/$(1).vcd \
	  > $(4)/$(1).probe.log 2>&1
	grep -q '^PROBE dumped' $(4)/$(1).probe.log || { tail -20 $(4)/$(1).probe.log; exit 1; }
	awk -f dv/gate/wt_x_flops.awk $(4)/$(1).vcd | sort -rn > $(4)/$(1).xflops
	head -1 $(4)/$(1).xflops
	gzip -f $(4)/$(1).vcd
	exit $$$$failed
endef
$(foreach u,$(GATE_UNITS),$(eval $(call GATE_TEST,$(u),unit_$(u),gate-sim,$(BUILD)/gate,netlist)))
$(foreach u,$(GATE_UNITS),$(eval $(call GATE_TEST,$(u),unit_$(u),gate-routed,$(BUILD)/gate-routed,routed netlist)))

# GATE-LEVEL TOP
# A top-level test on the full-size netlist of make synth, in the harness of the top-level tests,
# built by the simulator's Verilator interface with the same cell and macro models as the unit
# runs. The harness probe of the RTL is replaced by one bound to the netlist's commit counter and
# arm register, whose instance names synthesis keeps, so cases with counter deposits cannot run.
# The test passes when it ends in PASS and prints the same RESULT lines as its RTL run.
# GATE_TOP_NETLIST can name the netlist of a synthesis run in another build folder.
GATE_TOP_DIR := $(BUILD)/gate-top
GATE_TOP_NETLIST ?= $(BUILD)/synth/wt_top.v
GATE_TOP_BIN := $(GATE_TOP_DIR)/obj/Vwt_top
GATE_TOP_PROBE := rtl/wt_pkg.sv dv/gate/wt_tb_probe_gate.sv
GATE_TOP_JOBS ?= 3
TEST ?= uc1_directed

.PHONY: gate-top gate-top-build
gate-top-build: $(GATE_TOP_BIN)

$(GATE_TOP_DIR)/probe_bind.sv: $(GATE_TOP_NETLIST) dv/gate/wt_probe_nets.awk
	mkdir -p $(GATE_TOP_DIR)
	awk -v rules=$$(awk '/localparam int unsigned WT_RULES =/ { print $$6 + 0 }' rtl/wt_pkg.sv) \
	  -f dv/gate/wt_probe_nets.awk $< > $@.tmp && mv $@.tmp $@

$(GATE_TOP_DIR)/obj/Vwt_top.mk: $(GATE_TOP_NETLIST) $(GATE_TOP_DIR)/probe_bind.sv $(GATE_TOP_PROBE) $(GATE_MACROS)
	mkdir -p $(GATE_TOP_DIR)
	$(TOOL_GATE_VERILATE) $(TOP_VFLAGS) -Mdir $(GATE_TOP_DIR)/obj $(GATE_CELLS) $(GATE_MACROS) $(GATE_TOP_NETLIST) \
	  $(GATE_TOP_PROBE) $(GATE_TOP_DIR)/probe_bind.sv $(abspath $(TOP_MODEL_SRC) $(TOP_TB_SRC)) \
	  > $(GATE_TOP_DIR)/verilate.log 2>&1 || { rm -f $@; tail -40 $(GATE_TOP_DIR)/verilate.log; exit 1; }

$(GATE_TOP_BIN): $(GATE_TOP_DIR)/obj/Vwt_top.mk $(TOP_MODEL_SRC) $(TOP_TB_SRC) $(TOP_HDR)
	$(MAKE) -C $(GATE_TOP_DIR)/obj -f Vwt_top.mk -j $(GATE_TOP_JOBS) $(TOP_OPT) Vwt_top > $(GATE_TOP_DIR)/build.log 2>&1 \
	  || { tail -40 $(GATE_TOP_DIR)/build.log; exit 1; }

# The RTL run comes first, from the top-level rules, so that its RESULT lines are those of the
# present RTL and harness.
gate-top: $(GATE_TOP_BIN)
	$(MAKE) --no-print-directory top-$(TEST) TOP_SIM=verilator || exit 1
	grep '^RESULT' $(BUILD)/top/$(TEST).log > $(GATE_TOP_DIR)/$(TEST).rtl.result || exit 1
	start=$$(date +%s)
	$(GATE_TOP_BIN) +case=$(TOP_CASES)/$(TEST).case +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED_$(TEST)) \
	  > $(GATE_TOP_DIR)/$(TEST).log 2>&1
	status=$$?
	seconds=$$(( $$(date +%s) - start ))
	grep '^RESULT' $(GATE_TOP_DIR)/$(TEST).log > $(GATE_TOP_DIR)/$(TEST).result
	if [ $$status -eq 0 ] && tail -1 $(GATE_TOP_DIR)/$(TEST).log | grep -q '^PASS' && [ -s $(GATE_TOP_DIR)/$(TEST).result ] \
	  && cmp -s $(GATE_TOP_DIR)/$(TEST).rtl.result $(GATE_TOP_DIR)/$(TEST).result; then
	  cat $(GATE_TOP_DIR)/$(TEST).result
	  echo "$(TEST): PASS on the netlist, RESULT as on the RTL, $$seconds s" | tee $(GATE_TOP_DIR)/$(TEST).txt
	else
	  tail -30 $(GATE_TOP_DIR)/$(TEST).log
	  diff $(GATE_TOP_DIR)/$(TEST).rtl.result $(GATE_TOP_DIR)/$(TEST).result
	  echo "$(TEST): FAIL on the netlist, exit $$status, $$seconds s" | tee $(GATE_TOP_DIR)/$(TEST).txt
	  exit 1
	fi

# X START
# uc1_directed, uc5_dma and uc5_unaligned (which drives every FIFO port) run from X on the RTL.
# The two-state run of the harness, built with a recorder bound into wt_top, writes the ports at
# every rising clock edge and must pass. The
# replay bench drives those inputs into wt_top under the four-state simulator from X, with only
# the resets applied, and checks every output against the record and against X.
XSTART_TESTS := uc1_directed uc5_dma uc5_unaligned
XSTART_DIR := $(BUILD)/xstart
XSTART_BIN := $(XSTART_DIR)/obj/Vwt_top
XSTART_RECORDER := dv/gate/wt_replay_pkg.sv dv/gate/wt_port_record.sv
XSTART_BENCH := dv/gate/wt_replay_pkg.sv dv/gate/tb_wt_replay.sv

.PHONY: xstart $(addprefix xstart-,$(XSTART_TESTS))
xstart: $(addprefix xstart-,$(XSTART_TESTS))
	fail=0
	for test in $(XSTART_TESTS); do
	  cat $(XSTART_DIR)/$$test.txt
	  grep -q ': PASS' $(XSTART_DIR)/$$test.txt || fail=1
	done
	exit $$fail

$(XSTART_DIR)/obj/Vwt_top.mk: $(TOP_RTL) $(RTL_F) $(TOP_PROBE_SRC) $(XSTART_RECORDER)
	mkdir -p $(XSTART_DIR)
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(XSTART_DIR)/obj -f $(RTL_F) $(TOP_PROBE_SRC) $(XSTART_RECORDER) \
	  $(abspath $(TOP_MODEL_SRC) $(TOP_TB_SRC)) > $(XSTART_DIR)/verilate.log 2>&1 \
	  || { tail -40 $(XSTART_DIR)/verilate.log; exit 1; }

$(XSTART_BIN): $(XSTART_DIR)/obj/Vwt_top.mk $(TOP_MODEL_SRC) $(TOP_TB_SRC) $(TOP_HDR)
	$(MAKE) -C $(XSTART_DIR)/obj -f Vwt_top.mk -j 3 $(TOP_OPT) Vwt_top > $(XSTART_DIR)/build.log 2>&1 \
	  || { tail -40 $(XSTART_DIR)/build.log; exit 1; }

# $(1) test
define XSTART_TEST
$(XSTART_DIR)/$(1).rec: $(XSTART_BIN)
	if $(XSTART_BIN) +case=$(TOP_CASES)/$(1).case +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED_$(1)) \
	  +record=$$@.tmp > $(XSTART_DIR)/$(1).record.log 2>&1 && tail -1 $(XSTART_DIR)/$(1).record.log | grep -q '^PASS'; then
	  mv $$@.tmp $$@
	else
	  tail -20 $(XSTART_DIR)/$(1).record.log; rm -f $$@.tmp; exit 1
	fi

xstart-$(1): $(XSTART_DIR)/$(1).rec $(XSTART_BENCH)
	printf '%s\n' $(TOP_RTL) $(XSTART_BENCH) > $(XSTART_DIR)/$(1).f
	start=$$$$(date +%s)
	if $(call TOOL_SIM,$(XSTART_DIR)/$(1).f,tb_wt_replay,$(SEED)) +record=$(XSTART_DIR)/$(1).rec \
	  > $(XSTART_DIR)/$(1).log 2>&1 && grep -q '^PASS' $(XSTART_DIR)/$(1).log; then
	  grep '^RESULT' $(XSTART_DIR)/$(1).log
	  echo "$(1): PASS from X, $$$$(( $$$$(date +%s) - start )) s" | tee $(XSTART_DIR)/$(1).txt
	else
	  tail -30 $(XSTART_DIR)/$(1).log
	  echo "$(1): FAIL from X, $$$$(( $$$$(date +%s) - start )) s" | tee $(XSTART_DIR)/$(1).txt
	  exit 1
	fi
endef
$(foreach t,$(XSTART_TESTS),$(eval $(call XSTART_TEST,$(t))))

# GATE-LEVEL X START
# The port record of make xstart replayed into the full-size netlist from X under the four-state
# simulator, with the cell and macro models of the unit runs. Every output is checked against the
# two-state RTL run before each rising edge, as in the RTL replay.
.PHONY: gate-xstart
gate-xstart: $(XSTART_DIR)/$(TEST).rec $(XSTART_BENCH) $(GATE_TOP_NETLIST)
	mkdir -p $(GATE_TOP_DIR)
	printf '%s\n' $(SYNTH_PACKAGES) $(GATE_CELLS) $(GATE_MACROS) $(GATE_TOP_NETLIST) $(XSTART_BENCH) \
	  > $(GATE_TOP_DIR)/$(TEST).replay.f
	start=$$(date +%s)
	if $(call TOOL_GATE_SIM,$(GATE_TOP_DIR)/$(TEST).replay.f,tb_wt_replay,$(SEED)) +record=$(XSTART_DIR)/$(TEST).rec \
	  > $(GATE_TOP_DIR)/$(TEST).replay.log 2>&1 && grep -q '^PASS' $(GATE_TOP_DIR)/$(TEST).replay.log; then
	  grep '^RESULT' $(GATE_TOP_DIR)/$(TEST).replay.log
	  echo "$(TEST): PASS on the netlist from X, $$(( $$(date +%s) - start )) s" | tee $(GATE_TOP_DIR)/$(TEST).replay.txt
	else
	  tail -30 $(GATE_TOP_DIR)/$(TEST).replay.log
	  echo "$(TEST): FAIL on the netlist from X, $$(( $$(date +%s) - start )) s" | tee $(GATE_TOP_DIR)/$(TEST).replay.txt
	  exit 1
	fi

# CI
# Coverage runs every test with coverage on. The cover-point check reads the logs of the
# top-level tests, so it runs after them. The steps run side by side, each in a make of its own
# that writes its wall time, and the times are printed at the end. Every step gets the coverage
# setting of make ci, since its own goal would not set it.
CI_STEPS := lint elab ci-coverage formal formal-sim mutants

.PHONY: ci ci-coverage $(CI_STEPS:%=ci-step-%)
ci: $(CI_STEPS:%=ci-step-%)
	cat $(CI_STEPS:%=$(BUILD)/ci/%.time)

$(CI_STEPS:%=ci-step-%): ci-step-%:
	mkdir -p $(BUILD)/ci
	rm -f $(BUILD)/ci/$*.time
	start=$$(date +%s)
	$(MAKE) --no-print-directory $* TOP_JOBS=6 TEST_COVERAGE=$(TEST_COVERAGE) || { echo "ci step $*: failed"; exit 1; }
	echo "ci step $*: $$(( $$(date +%s) - start )) s" > $(BUILD)/ci/$*.time

ci-coverage: coverage
	$(MAKE) --no-print-directory top-cover TEST_COVERAGE=1

.PHONY: clean
clean:
	rm -rf $(BUILD)
