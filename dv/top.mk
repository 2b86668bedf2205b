# TOP-LEVEL TESTS
# Use case 1 on wt_top: a C++ harness built once under Verilator, checked against the reference
# model. Each test ends with PASS or FAIL and prints its RESULT line.

# TOP_SIM=simulator builds the same harness with the simulator instead of Verilator, in its own folder
TOP_SIM ?= verilator
# The Verilator build takes line coverage with the tests when COV_FLAGS is set (dv/coverage.mk).
ifeq ($(TOP_SIM),simulator)
TOP_DIR := $(BUILD)/top-simulator
TOP_VERILATE = $(TOOL_VERILATE)
TOP_COV_FLAGS :=
TOP_COV_SRC :=
TOP_COV_FILE =
TOP_COV_DAT =
else
TOP_DIR := $(BUILD)/top
TOP_VERILATE = $(VERILATOR)
TOP_COV_FLAGS := $(if $(COV_FLAGS),$(COV_FLAGS) +define+WT_COVERAGE_TOP=wt_top)
TOP_COV_SRC := $(if $(COV_FLAGS),$(COV_HOOK))
TOP_COV_FILE = $(call COV_FILE,top_$(1))
TOP_COV_DAT = $(if $(COV_FLAGS),$(COV_DATA)/top_$(1).dat)
endif
TOP_JOBS ?= 3
TOP_BIN := $(TOP_DIR)/obj/Vwt_top
TOP_CASES := dv/tests/cases
TOP_RTL := $(shell grep -v '^[#+]' $(RTL_F))
TOP_MODEL_SRC := dv/model/wt_model.cpp dv/model/wt_automaton.cpp
TOP_TB_SRC := dv/tb/wt_tb.cpp dv/tb/wt_case.cpp dv/tb/wt_check.cpp dv/tb/wt_expect.cpp dv/tb/wt_pcie.cpp \
  dv/tb/wt_fifo.cpp dv/tb/wt_cover.cpp
TOP_HDR := $(wildcard dv/model/*.h dv/tb/*.h)
# bound into the loader to report the apply cycle of every commit and ARM write, and to deposit
# into a line counter
TOP_PROBE_SRC := dv/tb/wt_tb_probe.vlt dv/tb/wt_tb_probe.sv
TOP_INCLUDES := -std=c++17 -I$(abspath dv/model) -I$(abspath dv/tb)
TOP_CXXFLAGS := -O2 $(TOP_INCLUDES)
# The generated model compiles at -O1: -O2 and the default -Os take far longer to build and run
# no faster. Code that runs once stays unoptimized, because with coverage its largest file takes
# about 20 minutes at -O1 and 18 s without.
TOP_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1
TOP_VFLAGS := --cc --exe -O2 --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module wt_top \
  -CFLAGS "$(TOP_INCLUDES)" -LDFLAGS -lz

# test name and its fixed seed
TOP_TESTS := uc1_directed uc1_random uc1_random2 uc1_errors uc1_line_reset uc1_host_reset uc1_tready \
  uc1_replay uc1_wrap uc1_trunc
TOP_SEED_uc1_directed := 1
TOP_SEED_uc1_random := 2
TOP_SEED_uc1_random2 := 3
TOP_SEED_uc1_errors := 4
TOP_SEED_uc1_line_reset := 5
TOP_SEED_uc1_host_reset := 6
TOP_SEED_uc1_tready := 7
TOP_SEED_uc1_replay := 8
TOP_SEED_uc1_wrap := 9
TOP_SEED_uc1_trunc := 10

# use cases 2, 3 and 6 and resets, with the targets each case states in its expect lines
TOP_TESTS += uc2_lines uc3_rules uc3_kill_reg uc4_reload uc4_image uc4_template uc4_map uc4_apply uc4_apply_filter \
  uc4_apply_settings uc6_stamps uc6_exact rst_line_order rst_host_traffic
TOP_SEED_uc4_reload := 41
TOP_SEED_uc4_image := 42
TOP_SEED_uc4_template := 43
TOP_SEED_uc4_map := 44
TOP_SEED_uc4_apply := 45
TOP_SEED_uc4_apply_filter := 46
TOP_SEED_uc4_apply_settings := 47
TOP_SEED_uc6_exact := 81
TOP_SEED_uc3_kill_reg := 33
TOP_SEED_uc2_lines := 21
TOP_SEED_uc3_rules := 31
TOP_SEED_uc6_stamps := 61
TOP_SEED_rst_line_order := 71
TOP_SEED_rst_host_traffic := 72

# use case 5, the host path, against the PCIe controller and host memory model
TOP_TESTS += uc5_dma uc5_host_reset uc5_host_reset2 uc5_throughput uc5_image uc5_template uc5_capture
TOP_SEED_uc5_dma := 51
TOP_SEED_uc5_host_reset := 52
TOP_SEED_uc5_host_reset2 := 6
TOP_SEED_uc5_throughput := 53
TOP_SEED_uc5_image := 54
TOP_SEED_uc5_template := 55
TOP_SEED_uc5_capture := 56

# use case 5 with host faults and MSI-X, on the traffic of uc1_directed
TOP_TESTS += uc5_fault_ur uc5_fault_malformed uc5_fault_poison uc5_fault_late uc5_fault_abort uc5_msix
TOP_SEED_uc5_fault_ur := 57
TOP_SEED_uc5_fault_malformed := 58
TOP_SEED_uc5_fault_poison := 59
TOP_SEED_uc5_fault_late := 60
TOP_SEED_uc5_fault_abort := 62
TOP_SEED_uc5_msix := 63

# use case 5 FIFO ports: one channel alone at full rate, unaligned buffers, long low ready, illegal keep
TOP_TESTS += uc5_throughput_h2c1 uc5_throughput_c2h2 uc5_unaligned uc5_ready_low uc5_keep_error
TOP_SEED_uc5_throughput_h2c1 := 57
TOP_SEED_uc5_throughput_c2h2 := 58
TOP_SEED_uc5_unaligned := 59
TOP_SEED_uc5_ready_low := 60
TOP_SEED_uc5_keep_error := 62

# line ports under line resets with a MAC that sees tready late, a counter across its carry, and
# every register after each reset
TOP_TESTS += uc2_rx_ready uc2_counter_carry uc2_line_idle rst_values
TOP_SEED_uc2_rx_ready := 22
TOP_SEED_uc2_counter_carry := 23
TOP_SEED_uc2_line_idle := 24
TOP_SEED_rst_values := 73

# use case 5 FIFO ports without an idle cycle across descriptor, buffer and 4 KB boundaries
TOP_TESTS += uc5_continuity
TOP_SEED_uc5_continuity := 64

# use case 5 H2C channels cleared and run again after each cause of a halt
TOP_TESTS += uc5_h2c_restart uc5_h2c_restart_timeout uc5_h2c_restart_descriptor
TOP_SEED_uc5_h2c_restart := 65
TOP_SEED_uc5_h2c_restart_timeout := 66
TOP_SEED_uc5_h2c_restart_descriptor := 67

# use case 5 RUN cleared on a C2H channel whose illegal keep waits behind beats with no buffer
TOP_TESTS += uc5_c2h_runclear uc5_c2h_runclear_ahead
TOP_SEED_uc5_c2h_runclear := 68
TOP_SEED_uc5_c2h_runclear_ahead := 68

# use case 5 FIFO ports without an idle cycle over whole streams at the specification's shortest buffers
TOP_TESTS += uc5_c2h_stream uc5_c2h_stream_800 uc5_c2h_stream_800_nowb uc5_h2c_stream uc5_h2c_stream_quota
TOP_SEED_uc5_c2h_stream := 69
TOP_SEED_uc5_c2h_stream_800 := 70
TOP_SEED_uc5_c2h_stream_800_nowb := 70
TOP_SEED_uc5_h2c_stream := 71
TOP_SEED_uc5_h2c_stream_quota := 72

# verdicts in their story's start cycle, story age on a long headline, template data after a reset,
# and the drop counters of frames that fail several checks
TOP_TESTS += uc1_fcs_header_beat uc4_free_template uc4_free_rules uc1_story_age rst_template_clear uc1_drop_counters
TOP_SEED_uc1_fcs_header_beat := 111
TOP_SEED_uc4_free_template := 115
TOP_SEED_uc4_free_rules := 116
TOP_SEED_uc1_story_age := 112
TOP_SEED_rst_template_clear := 113
TOP_SEED_uc1_drop_counters := 114

FORCE:

.PHONY: top-build top-model top-dryrun top-cases $(addprefix top-,$(TOP_TESTS))

top-build: $(TOP_BIN)

# The model of the RTL is generated only when the RTL or the list of harness sources changes,
# so a harness change recompiles the harness alone.
TOP_SOURCE_LIST := $(TOP_DIR)/sources.list
TOP_SOURCES := $(TOP_MODEL_SRC) $(TOP_TB_SRC) $(TOP_COV_FLAGS) $(TOP_COV_SRC)
$(shell mkdir -p $(TOP_DIR) && (echo '$(TOP_SOURCES)' | cmp -s - $(TOP_SOURCE_LIST) || echo '$(TOP_SOURCES)' > $(TOP_SOURCE_LIST)))

$(TOP_DIR)/obj/Vwt_top.mk: $(TOP_RTL) $(RTL_F) $(TOP_SOURCE_LIST) $(TOP_COV_SRC) $(TOP_PROBE_SRC)
	mkdir -p $(TOP_DIR)
	$(TOP_VERILATE) $(TOP_VFLAGS) $(TOP_COV_FLAGS) -Mdir $(TOP_DIR)/obj -f $(RTL_F) $(TOP_COV_SRC) $(TOP_PROBE_SRC) \
	  $(abspath $(TOP_MODEL_SRC) $(TOP_TB_SRC)) \
	  > $(TOP_DIR)/verilate.log 2>&1 || { tail -40 $(TOP_DIR)/verilate.log; exit 1; }

# Always handed to the generated makefile, which keeps the object dependencies, so a source
# edited during a build is still picked up by the next one.
$(TOP_BIN): $(TOP_DIR)/obj/Vwt_top.mk FORCE
	$(MAKE) -C $(TOP_DIR)/obj -f Vwt_top.mk -j $(TOP_JOBS) $(TOP_OPT) Vwt_top > $(TOP_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_DIR)/build.log; exit 1; }

# $(1) test name
define TOP_TEST
top-$(1): $(TOP_BIN)
	rm -f $(call TOP_COV_DAT,$(1))
	if $(TOP_BIN) +case=$(TOP_CASES)/$(1).case +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED_$(1)) \
	  $(call TOP_COV_FILE,$(1)) > $(TOP_DIR)/$(1).log 2>&1 && tail -1 $(TOP_DIR)/$(1).log | grep -q '^PASS'; then
	  grep '^RESULT' $(TOP_DIR)/$(1).log; tail -1 $(TOP_DIR)/$(1).log
	else
	  rm -f $(call TOP_COV_DAT,$(1)); tail -30 $(TOP_DIR)/$(1).log
	  if [ -n "$$(filter $(1),$$(TOP_KNOWN_FAIL))" ]; then echo "known issue: $(1) fails"; else exit 1; fi
	fi
endef
$(foreach t,$(TOP_TESTS),$(eval $(call TOP_TEST,$(t))))

# One test on the RAM wrappers' macro branch, with the macro models of dv/macros
TOP_MACRO_DIR := $(BUILD)/top-macro
TOP_MACRO_BIN := $(TOP_MACRO_DIR)/obj/Vwt_top
TOP_MACRO_SRC := $(wildcard dv/macros/*.sv)

.PHONY: top-macro-build top-macro-uc1_directed

top-macro-build: $(TOP_MACRO_BIN)

$(TOP_MACRO_DIR)/obj/Vwt_top.mk: $(TOP_RTL) $(RTL_F) $(TOP_MACRO_SRC) $(TOP_PROBE_SRC)
	mkdir -p $(TOP_MACRO_DIR)
	$(VERILATOR) $(TOP_VFLAGS) -DWT_ASAP7_MACROS -Mdir $(TOP_MACRO_DIR)/obj $(TOP_MACRO_SRC) -f $(RTL_F) $(TOP_PROBE_SRC) \
	  $(abspath $(TOP_MODEL_SRC) $(TOP_TB_SRC)) > $(TOP_MACRO_DIR)/verilate.log 2>&1 \
	  || { tail -40 $(TOP_MACRO_DIR)/verilate.log; exit 1; }

$(TOP_MACRO_BIN): $(TOP_MACRO_DIR)/obj/Vwt_top.mk $(TOP_MODEL_SRC) $(TOP_TB_SRC) $(TOP_HDR)
	$(MAKE) -C $(TOP_MACRO_DIR)/obj -f Vwt_top.mk -j 4 $(TOP_OPT) Vwt_top > $(TOP_MACRO_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_MACRO_DIR)/build.log; exit 1; }

top-macro-uc1_directed: $(TOP_MACRO_BIN)
	if $(TOP_MACRO_BIN) +case=$(TOP_CASES)/uc1_directed.case +verilator+rand+reset+2 \
	  +verilator+seed+$(TOP_SEED_uc1_directed) > $(TOP_MACRO_DIR)/uc1_directed.log 2>&1 \
	  && tail -1 $(TOP_MACRO_DIR)/uc1_directed.log | grep -q '^PASS'; then
	  grep '^RESULT' $(TOP_MACRO_DIR)/uc1_directed.log; tail -1 $(TOP_MACRO_DIR)/uc1_directed.log
	else
	  tail -30 $(TOP_MACRO_DIR)/uc1_directed.log; exit 1
	fi

# Reference model alone: spec examples, image builder against brute force, directed cases
$(TOP_DIR)/model_selftest: $(TOP_MODEL_SRC) dv/model/wt_model_test.cpp $(TOP_HDR)
	mkdir -p $(TOP_DIR)
	$(CXX) $(TOP_CXXFLAGS) -o $@ dv/model/wt_model_test.cpp $(TOP_MODEL_SRC)

top-model: $(TOP_DIR)/model_selftest
	$(TOP_DIR)/model_selftest > $(TOP_DIR)/model_selftest.log || { cat $(TOP_DIR)/model_selftest.log; exit 1; }
	tail -1 $(TOP_DIR)/model_selftest.log

# Model with ideal MAC timing on every case, no RTL
$(TOP_DIR)/dryrun: $(TOP_MODEL_SRC) dv/tb/wt_dryrun.cpp dv/tb/wt_case.cpp dv/tb/wt_check.cpp $(TOP_HDR)
	mkdir -p $(TOP_DIR)
	$(CXX) $(TOP_CXXFLAGS) -o $@ dv/tb/wt_dryrun.cpp dv/tb/wt_case.cpp dv/tb/wt_check.cpp $(TOP_MODEL_SRC) -lz

top-dryrun: $(TOP_DIR)/dryrun
	fail=0
	for t in $(TOP_TESTS); do
	  $(TOP_DIR)/dryrun $(TOP_CASES)/$$t.case > $(TOP_DIR)/$$t.dryrun.log || fail=1
	  tail -2 $(TOP_DIR)/$$t.dryrun.log
	done
	exit $$fail

# Regenerates the committed pcap and case files (needs Scapy)
top-cases:
	python3 $(TOP_CASES)/gen_cases.py

# COVER POINTS
# The points of the test plan against the COVER lines of the top-level test logs. A point that no
# passing test hits fails the check, unless the plan lists it under "Points not reached". The logs
# are those of the last top-level test run in this build folder, so the check runs after the tests
# (COVER_LOGS=$(COV_DIR)/top reads the logs of the coverage run instead).
TEST_PLAN := doc/test_plan.rst
COVER_LOGS ?= $(TOP_DIR)

.PHONY: top-cover

top-cover:
	@awk -v tests="$(TOP_TESTS)" -v dir="$(COVER_LOGS)" '
	  /^Points not reached/ { excluded = 1 }
	  /^   \* - ``[a-z0-9_]+\.[a-z0-9_]+``$$/ {
	    point = $$3
	    gsub(/`/, "", point)
	    if (!(point in state)) order[++points] = point
	    state[point] = excluded ? "excluded" : "planned"
	  }
	  END {
	    fail = 0
	    n = split(tests, list, " ")
	    for (i = 1; i <= n; i++) {
	      file = dir "/" list[i] ".log"
	      lines = 0
	      last = ""
	      found = 0
	      while ((getline line < file) > 0) {
	        lines++
	        last = line
	        if (line ~ /^COVER /) held[++found] = line
	      }
	      close(file)
	      if (lines == 0) {
	        print "no log of " list[i] ", run the top-level tests first"
	        fail = 1
	        continue
	      }
	      if (last !~ /^PASS/) {
	        print "not counted: " list[i] " did not pass"
	        continue
	      }
	      for (j = 1; j <= found; j++) {
	        split(held[j], field, " ")
	        if (!(field[2] in state)) {
	          print "COVER point " field[2] " of " list[i] " is not in the test plan"
	          fail = 1
	          continue
	        }
	        count[field[2]] += field[3]
	        who[field[2]] = who[field[2]] " " list[i]
	      }
	    }
	    printf "%-36s %10s  %-9s %s\n", "point", "count", "status", "tests"
	    missed = 0
	    for (i = 1; i <= points; i++) {
	      p = order[i]
	      status = count[p] > 0 ? "hit" : state[p] == "excluded" ? "excluded" : "MISSED"
	      if (status == "hit" && state[p] == "excluded") status = "hit, excl"
	      printf "%-36s %10d  %-9s%s\n", p, count[p], status, who[p]
	      if (status == "MISSED") missed++
	    }
	    printf "%d points, %d missed\n", points, missed
	    if (points == 0) print "no cover point found in the test plan"
	    exit fail || missed > 0 || points == 0
	  }' $(TEST_PLAN)
