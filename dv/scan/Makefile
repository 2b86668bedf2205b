ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/scan
# stimulus seed, also the seed of the random initial state
SEED ?= 1
JOBS ?= 8

RTL := $(ROOT)/rtl
DV := $(ROOT)/dv/scan
RTL_SRCS := $(RTL)/wt_pkg.sv $(RTL)/wt_ram_sp.sv $(RTL)/wt_scan_engine.sv \
	$(RTL)/wt_scan_copy.sv $(RTL)/wt_scan_result.sv $(RTL)/wt_scan_slice.sv \
	$(RTL)/wt_scan_feed.sv $(RTL)/wt_scan.sv
TB_SRCS := $(DV)/tb_scan.sv
CPP_SRCS := $(DV)/tb_scan.cpp $(DV)/wt_image.cpp $(DV)/wt_brute.cpp
DEPS := $(RTL_SRCS) $(TB_SRCS) $(CPP_SRCS) $(DV)/wt_image.h $(DV)/wt_brute.h
# models of the platform's RAM macros, for the wrappers' macro branch
MACRO_SRCS := $(wildcard $(ROOT)/dv/macros/*.sv)

# The code that runs once stays unoptimized: with coverage, the full array's largest such file
# takes over half an hour at -O1.
VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_scan -CFLAGS "-std=c++17 -I$(DV)" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0"
RUN_FLAGS := +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
# $(1) run name, for the arguments of a coverage build (dv/coverage/scan.mk)
COV_RUN =

.PHONY: test small full lint small-build full-build test-macro small-macro full-macro

# small and full run every test of the harness, then check that the buffer-reuse assertion fires

test: small full

small-build: $(BUILD)/small/Vtb_scan
full-build: $(BUILD)/full/Vtb_scan

$(BUILD)/small/Vtb_scan: $(DEPS)
	mkdir -p $(BUILD)/small
	verilator $(VERILATOR_FLAGS) -GFULL=0 --Mdir $(BUILD)/small -o Vtb_scan \
		$(RTL_SRCS) $(TB_SRCS) $(CPP_SRCS)

$(BUILD)/full/Vtb_scan: $(DEPS)
	mkdir -p $(BUILD)/full
	verilator $(VERILATOR_FLAGS) -GFULL=1 -CFLAGS -DWT_SCAN_FULL --Mdir $(BUILD)/full \
		-o Vtb_scan $(RTL_SRCS) $(TB_SRCS) $(CPP_SRCS)

# the same harness on the wrappers' macro branch, with the macro models
test-macro: small-macro full-macro

$(BUILD)/small-macro/Vtb_scan: $(DEPS) $(MACRO_SRCS)
	mkdir -p $(BUILD)/small-macro
	verilator $(VERILATOR_FLAGS) -DWT_ASAP7_MACROS -GFULL=0 --Mdir $(BUILD)/small-macro -o Vtb_scan \
		$(MACRO_SRCS) $(RTL_SRCS) $(TB_SRCS) $(CPP_SRCS)

$(BUILD)/full-macro/Vtb_scan: $(DEPS) $(MACRO_SRCS)
	mkdir -p $(BUILD)/full-macro
	verilator $(VERILATOR_FLAGS) -DWT_ASAP7_MACROS -GFULL=1 -CFLAGS -DWT_SCAN_FULL \
		--Mdir $(BUILD)/full-macro -o Vtb_scan $(MACRO_SRCS) $(RTL_SRCS) $(TB_SRCS) $(CPP_SRCS)

small full small-macro full-macro: %: $(BUILD)/%/Vtb_scan
	$(BUILD)/$*/Vtb_scan $(RUN_FLAGS) $(call COV_RUN,$*) | tee $(BUILD)/$*/test.log
	@grep -q '^PASS ' $(BUILD)/$*/test.log
	$(BUILD)/$*/Vtb_scan +test=dr3 $(RUN_FLAGS) $(call COV_RUN,$*_dr3) > $(BUILD)/$*/dr3.log 2>&1 || true
	@grep -q 'position written twice' $(BUILD)/$*/dr3.log && grep '^PASS ' $(BUILD)/$*/dr3.log \
		|| (echo "FAIL $*: buffer-reuse assertion did not fire"; exit 1)

lint:
	mkdir -p $(BUILD)
	verilator --lint-only -Wall --assert $(DV)/wt_scan.vlt $(RTL_SRCS) --top-module wt_scan
	verilator --lint-only -Wall --assert $(DV)/wt_scan.vlt $(RTL_SRCS) $(TB_SRCS) \
		--top-module tb_scan -GFULL=0
	slang --top wt_scan $(RTL_SRCS)
	slang --top tb_scan -G FULL=0 $(RTL_SRCS) $(TB_SRCS)
