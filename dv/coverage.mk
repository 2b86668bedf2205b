# COVERAGE
# Line and branch coverage of the design files, taken from the runs of make test. With
# TEST_COVERAGE=1, which make coverage sets, every unit test, the scan-core testbench and the
# top-level harness are built once with --coverage-line, and each passing run leaves its data
# file, so coverage adds only the merge and the report to the tests. A change of TEST_COVERAGE
# rebuilds every test. The exclusions are applied by the report, so editing them rebuilds nothing.

ifneq ($(filter coverage ci,$(or $(MAKECMDGOALS),ci)),)
TEST_COVERAGE := 1
endif
TEST_COVERAGE ?= 0
COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_HOOK := dv/coverage/wt_coverage_hook.sv
COV_MIN ?= 90

ifeq ($(TEST_COVERAGE),1)
COV_FLAGS := --coverage-line
# $(1) name of the data file
COV_FILE = +verilator+coverage+file+$(abspath $(COV_DATA))/$(1).dat
else
COV_FLAGS :=
COV_FILE =
endif

COV_STAMP := $(BUILD)/test/coverage.flag
$(shell mkdir -p $(BUILD)/test $(COV_DATA) && (echo '$(COV_FLAGS)' | cmp -s - $(COV_STAMP) || echo '$(COV_FLAGS)' > $(COV_STAMP)))

.PHONY: coverage coverage-report coverage-clean

# A failing test fails make test and so this target. A test in KNOWN_FAIL or TOP_KNOWN_FAIL
# leaves no data.
COV_EXPECTED = $(filter-out $(KNOWN_FAIL),$(TESTS)) scan_small scan_small_dr3 scan_full scan_full_dr3 \
  $(addprefix top_,$(filter-out $(TOP_KNOWN_FAIL),$(TOP_TESTS)))

coverage: test
	if [ "$(TEST_COVERAGE)" != 1 ]; then echo "FAIL coverage: the tests were built with TEST_COVERAGE=$(TEST_COVERAGE)"; exit 1; fi
	missing=
	for name in $(COV_EXPECTED); do [ -s $(COV_DATA)/$$name.dat ] || missing="$$missing $$name"; done
	if [ -n "$$missing" ]; then echo "FAIL coverage: no data from$$missing"; exit 1; fi
	dv/coverage/report.sh $(COV_DIR) $(COV_MIN)

coverage-report:
	dv/coverage/report.sh $(COV_DIR) $(COV_MIN)

# The passing tests are run again by the next make test, so they write their data again.
coverage-clean:
	rm -rf $(COV_DIR) $(BUILD)/test/*.pass
