# Formal proofs, one SymbiYosys file per unit in dv/formal. Every task of a file must pass:
# sby exits non-zero on a failed, undecided or timed-out task, and so does the target.
SBY ?= sby
FORMAL_PROOFS := wt_cdc_fifo wt_rule wt_eq wt_arb
FORMAL_BUILD = $(abspath $(BUILD))/formal

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal proofs passed: $(words $(FORMAL_PROOFS))"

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
