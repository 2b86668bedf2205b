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
.PHONY: elab
elab:
	mkdir -p $(BUILD)/elab
	$(TOOL_ELAB) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	cat $(BUILD)/elab/elab.log

# SYNTH
.PHONY: synth
synth:
	mkdir -p $(BUILD)/synth
	$(TOOL_SYNTH) wt_top $(RTL_F) syn/wt_top.sdc $(BUILD)/synth $(ASAP7_SLOW_LIBS)

# LAYOUT
# make pnr TOP=unit synthesizes the unit with the layout constraints of syn/wt_pnr.sdc and takes
# it through the stock flow with syn/config.mk to GDS, in $(BUILD)/pnr/unit. A second call only
# redoes the stages whose inputs changed. make pnr-report reads the reports of every unit laid out.
PNR_UNITS := wt_time wt_rx wt_arb wt_norm wt_rule wt_csr wt_eq wt_dma wt_disp wt_ord wt_scan_slice \
  wt_scan_result
PNR_CORES ?= 3
PNR_ROOT = $(abspath $(BUILD))/pnr
PNR_DIR = $(PNR_ROOT)/$(TOP)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_NETLIST = $(PNR_DIR)/synth/$(if $(filter wt_top,$(TOP)),,$(TOP)/)$(TOP).v
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(TOP) WT_PNR_DIR=$(PNR_DIR) NUM_CORES=$(PNR_CORES) $(TOOL_PNR_VARS)

.PHONY: pnr pnr-report

$(PNR_NETLIST): $(RTL_FILES) $(RTL_F) syn/wt_pnr.sdc
	DESIGN_NAME=$(TOP) $(MAKE) --no-print-directory synth TOP=$(TOP) BUILD=$(PNR_DIR) \
	  SYNTH_THREADS=$(PNR_CORES) SYNTH_UNIT_SDC=syn/wt_pnr.sdc SYNTH_UNIT_FILES="$(RTL_FILES)"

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
TOP_PASSING += uc2_lines uc3_rules uc3_kill_reg uc4_reload uc4_image uc4_template uc4_map uc6_stamps uc6_exact rst_line_order rst_host_traffic
TOP_PASSING += uc5_dma uc5_host_reset uc5_host_reset2 uc5_image uc5_template uc5_capture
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

# CI
# Coverage runs every test with coverage on. The cover-point check reads the logs of the
# top-level tests, so it runs after them.
.PHONY: ci ci-coverage
ci: TOP_JOBS := 6
ci: lint elab ci-coverage formal formal-sim mutants

ci-coverage: coverage
	$(MAKE) --no-print-directory top-cover TEST_COVERAGE=1

.PHONY: clean
clean:
	rm -rf $(BUILD)
