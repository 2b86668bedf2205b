# COVERAGE
# Line and branch coverage of the design files over the tests of dv/tests.mk, the scan-core
# testbench and, when the Makefile includes dv/top.mk, the top-level tests (make -j4 coverage).

COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_VLT := dv/coverage/wt_coverage.vlt
COV_HOOK := dv/coverage/wt_coverage_hook.sv
COV_JOBS ?= 4
COV_MIN ?= 90
COV_FLAGS := --coverage-line -CFLAGS -O1 --build-jobs $(COV_JOBS) $(COV_VLT)
COV_RUN := +verilator+rand+reset+2 +verilator+seed+$(SEED)
COV_SCAN_SIZES := small full

.PHONY: coverage coverage-units coverage-scan coverage-top coverage-report coverage-clean

# A failing test leaves no data and a .failed mark, so the report still runs and the target
# fails after it. Tests listed in KNOWN_FAIL leave no mark.
coverage: coverage-units coverage-scan coverage-top
	dv/coverage/report.sh $(COV_DIR) $(COV_MIN)
	status=$$?
	failed=$$(cd $(COV_DIR) && ls *.failed 2>/dev/null | sed 's/\.failed$$//')
	if [ -n "$$failed" ]; then echo "FAIL coverage: failing tests gave no data:" $$failed; exit 1; fi
	exit $$status

coverage-report:
	dv/coverage/report.sh $(COV_DIR) $(COV_MIN)

coverage-clean:
	rm -rf $(COV_DIR)

# UNIT TESTS
# Same sources, top and arguments as the test target, built again with coverage. Submodules
# come in through -Irtl, so every build depends on all design files, and Verilator skips a
# build whose own inputs did not change.
COV_RTL := $(wildcard rtl/*.sv)

# $(1) test name, $(2) top module, $(3) sources, $(4) run arguments
define COV_TEST
$(COV_DIR)/$(1)/V$(2): $(3) $(RTL_F) $(COV_VLT) $(COV_RTL)
	mkdir -p $(COV_DIR)/$(1)
	$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module $(2) -Mdir $(COV_DIR)/$(1) $(3) \
	  > $(COV_DIR)/$(1).build.log 2>&1 || { tail -40 $(COV_DIR)/$(1).build.log; exit 1; }

$(COV_DATA)/$(1).dat: $(COV_DIR)/$(1)/V$(2)
	mkdir -p $(COV_DATA)
	rm -f $$@ $$@.part $(COV_DIR)/$(1).failed
	if $(COV_DIR)/$(1)/V$(2) $(COV_RUN) +verilator+coverage+file+$$@.part $(4) > $(COV_DIR)/$(1).log 2>&1 \
	  && grep -q '^PASS' $(COV_DIR)/$(1).log && [ -s $$@.part ]; then
	  mv $$@.part $$@; grep '^PASS' $(COV_DIR)/$(1).log
	else
	  tail -20 $(COV_DIR)/$(1).log; rm -f $$@.part
	  if [ -n "$(filter $(1),$(KNOWN_FAIL))" ]; then echo "known issue: $(1) fails"; else touch $(COV_DIR)/$(1).failed; fi
	fi
endef

$(foreach t,$(TESTS),$(eval $(call COV_TEST,$(t),$(TOP_$(t)),$(SRC_$(t)),$(ARGS_$(t)))))

coverage-units: $(addprefix $(COV_DATA)/,$(addsuffix .dat,$(TESTS)))

# SCAN CORE
# The harness is built by its own Makefile with the flags of dv/coverage/scan.mk added, and
# the sub-make rebuilds only what changed. Each size runs the full test and the buffer-reuse
# test, which passes when the design flags the reused buffer.

.PHONY: coverage-force
.PRECIOUS: $(COV_DIR)/scan/%/Vtb_scan
coverage-force:

$(COV_DIR)/scan/%/Vtb_scan: coverage-force
	mkdir -p $(COV_DIR)/scan/$*
	$(MAKE) --no-print-directory -f dv/scan/Makefile -f dv/coverage/scan.mk \
	  BUILD=$(abspath $(COV_DIR))/scan JOBS=$(COV_JOBS) $*-build > $(COV_DIR)/scan_$*.build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/scan_$*.build.log; exit 1; }

$(COV_DATA)/scan_%.dat: $(COV_DIR)/scan/%/Vtb_scan
	mkdir -p $(COV_DATA)
	rm -f $@ $@.part $(COV_DATA)/scan_$*_dr3.dat $(COV_DIR)/scan_$*.failed
	$< +test=dr3 +seed=$(SEED) $(COV_RUN) +verilator+coverage+file+$@.dr3 > $(COV_DIR)/scan_$*_dr3.log 2>&1
	if $< +seed=$(SEED) $(COV_RUN) +verilator+coverage+file+$@.part > $(COV_DIR)/scan_$*.log 2>&1 \
	  && grep -q '^PASS ' $(COV_DIR)/scan_$*.log && [ -s $@.part ] \
	  && grep -q 'position written twice' $(COV_DIR)/scan_$*_dr3.log && grep -q '^PASS ' $(COV_DIR)/scan_$*_dr3.log; then
	  mv $@.dr3 $(COV_DATA)/scan_$*_dr3.dat; mv $@.part $@; grep -h '^PASS ' $(COV_DIR)/scan_$*.log $(COV_DIR)/scan_$*_dr3.log
	else
	  tail -20 $(COV_DIR)/scan_$*.log $(COV_DIR)/scan_$*_dr3.log; rm -f $@.part $@.dr3; touch $(COV_DIR)/scan_$*.failed
	fi

coverage-scan: $(addprefix $(COV_DATA)/scan_,$(addsuffix .dat,$(COV_SCAN_SIZES)))

# TOP-LEVEL TESTS
# Read when the recipe runs, so dv/top.mk may be included before or after this file. Verilator
# skips the build when no input changed.

coverage-top:
	rm -f $(COV_DIR)/top_*.failed
	if [ -z "$(strip $(TOP_TESTS))" ]; then echo "coverage: no top-level tests in this build"; exit 0; fi
	mkdir -p $(COV_DIR)/top $(COV_DATA)
	$(VERILATOR) $(TOP_VFLAGS) --build --coverage-line -CFLAGS -O1 --build-jobs $(COV_JOBS) +define+WT_COVERAGE_TOP=wt_top \
	  $(COV_VLT) -Mdir $(COV_DIR)/top/obj -f $(RTL_F) $(COV_HOOK) $(abspath $(TOP_MODEL_SRC) $(TOP_TB_SRC)) \
	  > $(COV_DIR)/top/build.log 2>&1 || { tail -40 $(COV_DIR)/top/build.log; exit 1; }
	for spec in $(foreach t,$(TOP_TESTS),$(t):$(TOP_SEED_$(t))); do
	  name=$${spec%%:*}; seed=$${spec##*:}; data=$(COV_DATA)/top_$$name.dat
	  rm -f $$data
	  if $(COV_DIR)/top/obj/Vwt_top +case=$(TOP_CASES)/$$name.case +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +verilator+coverage+file+$$data.part > $(COV_DIR)/top/$$name.log 2>&1 \
	    && tail -1 $(COV_DIR)/top/$$name.log | grep -q '^PASS' && [ -s $$data.part ]; then
	    mv $$data.part $$data; tail -1 $(COV_DIR)/top/$$name.log
	  else
	    tail -3 $(COV_DIR)/top/$$name.log; rm -f $$data.part
	    case " $(KNOWN_FAIL) " in
	      *" $$name "*) echo "known issue: $$name fails" ;;
	      *) touch $(COV_DIR)/top_$$name.failed ;;
	    esac
	  fi
	done
