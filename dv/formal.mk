# Formal proofs, one SymbiYosys file per unit in dv/formal. Every task of a file must pass:
# sby exits non-zero on a failed, undecided or timed-out task, and so does the target.
SBY ?= sby
FORMAL_PROOFS := wt_cdc_fifo wt_cdc_reset wt_rule wt_eq wt_arb wt_disp wt_ord_lowest
FORMAL_BUILD = $(abspath $(BUILD))/formal

.PHONY: formal formal-m16 formal-wt_dma_eng formal-sim $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-wt_dma_eng formal-m16
	@echo "formal proofs passed: $(words $(FORMAL_PROOFS) wt_dma_eng) units and M16"

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd dv/formal || exit 1
	if $(SBY) -f --prefix $(FORMAL_BUILD)/$* $*.sby > $(FORMAL_BUILD)/$*.log 2>&1; then
	  grep -E '\] DONE' $(FORMAL_BUILD)/$*.log
	else
	  grep -E 'failed assertion|unreached cover|\] DONE|ERROR' $(FORMAL_BUILD)/$*.log
	  echo "FAIL formal $*: see $(FORMAL_BUILD)/$*.log"
	  exit 1
	fi

# DMA TAG PROTOCOL AT 4 TAGS
# The engine blocks take their tag count from the package, so the proof reads a copy of the
# package with 4 tags and a 2-bit index. Each of the two lines must be replaced exactly once.
DMA_DIR = $(FORMAL_BUILD)/wt_dma_eng
formal-wt_dma_eng:
	@mkdir -p $(DMA_DIR)
	for pattern in 'WT_DMA_TAGS = 32;' 'WT_DMA_TAG_W = 5;'; do
	  if [ "$$(grep -cF -- "$$pattern" rtl/wt_pkg.sv)" -ne 1 ]; then echo "FAIL formal-wt_dma_eng: $$pattern not found once"; exit 1; fi
	done
	sed -e 's/WT_DMA_TAGS = 32;/WT_DMA_TAGS = 4;/' -e 's/WT_DMA_TAG_W = 5;/WT_DMA_TAG_W = 2;/' rtl/wt_pkg.sv > $(DMA_DIR)/wt_pkg.sv
	sed -e 's#^\.\./\.\./rtl/wt_pkg\.sv$$#$(DMA_DIR)/wt_pkg.sv#' -e 's#^\.\./\.\./rtl/#$(abspath rtl)/#' \
	  -e 's#^wt_dma_eng_props\.sv$$#$(abspath dv/formal)/wt_dma_eng_props.sv#' dv/formal/wt_dma_eng.sby > $(DMA_DIR)/wt_dma_eng.sby
	if $(SBY) -f --prefix $(DMA_DIR)/run $(DMA_DIR)/wt_dma_eng.sby > $(FORMAL_BUILD)/wt_dma_eng.log 2>&1; then
	  grep -E '\] DONE' $(FORMAL_BUILD)/wt_dma_eng.log
	else
	  grep -E 'failed assertion|unreached cover|\] DONE|ERROR' $(FORMAL_BUILD)/wt_dma_eng.log
	  echo "FAIL formal-wt_dma_eng: see $(FORMAL_BUILD)/wt_dma_eng.log"
	  exit 1
	fi

# PLANTED FAULT M16
# The event-queue proof of wt_disp again, on a copy of the unit with row M16 applied. Both the
# unit and the copy then keep every no-context record, so neither takes its clamp branch, the
# only place where they differ.
M16_DIR = $(FORMAL_BUILD)/m16
formal-m16:
	@mkdir -p $(M16_DIR)
	IFS=$$'\t' read -r _ file _ _ old new _ <<< "$$(awk -F'\t' '$$1 == "M16"' dv/mutants/mutants.tsv)"
	hits=$$(grep -nxF -- "$$old" "$$file" | cut -d: -f1)
	if [ "$$(printf '%s\n' "$$hits" | grep -c .)" -ne 1 ]; then echo "FAIL formal-m16: line of M16 gone"; exit 1; fi
	awk -v n="$$hits" -v text="$$new" 'NR == n { print text; next } { print }' "$$file" > $(M16_DIR)/wt_disp.sv
	if cmp -s "$$file" $(M16_DIR)/wt_disp.sv; then echo "FAIL formal-m16: copy not changed"; exit 1; fi
	sed -e 's#^\.\./\.\./rtl/wt_disp\.sv$$#$(M16_DIR)/wt_disp.sv#' -e 's#^\.\./\.\./rtl/#$(abspath rtl)/#' \
	  -e 's#^wt_disp_props\.sv$$#$(abspath dv/formal)/wt_disp_props.sv#' dv/formal/wt_disp.sby > $(M16_DIR)/wt_disp_m16.sby
	if $(SBY) -f --prefix $(M16_DIR)/run $(M16_DIR)/wt_disp_m16.sby prove > $(M16_DIR).log 2>&1; then
	  grep -E '\] DONE' $(M16_DIR).log
	else
	  grep -E 'failed assertion|\] DONE|ERROR' $(M16_DIR).log
	  echo "FAIL formal-m16: see $(M16_DIR).log"
	  exit 1
	fi

# PROPERTIES IN SIMULATION
# The unit testbenches that exercise the proved units, run by the simulator with the property
# files bound. A run passes when the simulator exits 0 and the testbench prints PASS.
FORMAL_SIM_TESTS := unit_wt_csr unit_wt_rule unit_wt_dispeq unit_wt_arb unit_wt_dma_engine
FORMAL_SIM_PROPS_unit_wt_csr := dv/formal/wt_cdc_fifo_props.sv
FORMAL_SIM_PROPS_unit_wt_rule := dv/formal/wt_rule_props.sv
FORMAL_SIM_PROPS_unit_wt_dispeq := dv/formal/wt_eq_props.sv dv/formal/wt_disp_props.sv
FORMAL_SIM_PROPS_unit_wt_arb := dv/formal/wt_arb_props.sv
FORMAL_SIM_PROPS_unit_wt_dma_engine := dv/formal/wt_dma_eng_props.sv

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIM_TESTS))
	@echo "testbenches with bound properties passed: $(words $(FORMAL_SIM_TESTS))"

$(addprefix formal-sim-,$(FORMAL_SIM_TESTS)): formal-sim-%:
	@mkdir -p $(FORMAL_BUILD)/sim/$*
	printf '%s\n' $(abspath $(filter-out %.vlt,$(SRC_$*)) $(FORMAL_SIM_PROPS_$*)) > $(FORMAL_BUILD)/sim/$*.f
	cd $(FORMAL_BUILD)/sim/$* || exit 1
	if $(call TOOL_SIM,$(FORMAL_BUILD)/sim/$*.f,$(TOP_$*),$(SEED)) $(ARGS_$*) > $(FORMAL_BUILD)/sim/$*.log 2>&1 \
	  && grep -q '^PASS' $(FORMAL_BUILD)/sim/$*.log; then
	  grep "^PASS" $(FORMAL_BUILD)/sim/$*.log
	else
	  tail -20 $(FORMAL_BUILD)/sim/$*.log
	  echo "FAIL formal-sim $*: see $(FORMAL_BUILD)/sim/$*.log"
	  exit 1
	fi
