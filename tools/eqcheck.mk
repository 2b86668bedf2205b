# Equivalence of a unit's netlist with its RTL, and the simulator's flags for netlists.

EQCHECK ?= eqcheck
EQ_THREADS ?= 3
# memory budget of one check in GB, on a machine that others share, where a caller gives none
EQ_RSS_GB ?= 6

# the verdict of the exit code in the shell variable code
EQ_VERDICT = case $$code in \
    0) verdict=pass ;; 1) verdict="not equivalent" ;; 2) verdict="no answer" ;; \
    3) verdict="netlist refused" ;; 4) verdict="job, library or reference refused" ;; \
    124) verdict="no answer, stopped at the budget" ;; *) verdict="eqcheck could not run" ;; \
  esac

# $(1) run folder of the unit ($(BUILD)/synth/UNIT), $(2) wall budget in seconds, $(3) result file,
# $(4) memory budget in GB (EQ_RSS_GB if empty).
# eqcheck runs in the real folder of the run on the inputs of eq/. The result file gets one line:
# the unit, its verdict, the exit code, the wall time and the peak memory of the report
# (peak_rss_mb of eq/report.json, "unknown" where the run wrote no report); only exit 0 is a pass.
# A run cut by the timeout, a little past the budget, counts as no answer.
TOOL_EQCHECK = dir=$$(realpath $(1)); unit=$$(basename $$dir); \
  { cat $$dir/eq.yaml; echo "budget_wall_s: $(2)"; echo "threads: $(EQ_THREADS)"; echo "budget_rss_gb: $(or $(4),$(EQ_RSS_GB))"; \
    echo "log_file: 'eq/eqcheck.log'"; } > $$dir/eq_run.yaml; \
  rm -f $$dir/eq/report.json; start=$$(date +%s); \
  ( cd $$dir && timeout $$(( $(2) + 300 )) $(EQCHECK) --config eq_run.yaml > eq/run.log 2>&1 ); code=$$?; \
  $(EQ_VERDICT); \
  peak=$$(grep -o '"peak_rss_mb": *[0-9]*' $$dir/eq/report.json 2>/dev/null | grep -o '[0-9]*$$'); \
  echo "$$unit: $$verdict (exit $$code, $$(( $$(date +%s) - start )) s, peak $${peak:-unknown} MB)" | tee $(3); \
  grep -h 'Verdict' $$dir/eq/run.log | tail -1 | sed 's/^.*Verdict/  Verdict/'; \
  [ $$code -eq 0 ]

# gate-level runs: the netlist from X with the cell models and no timing
TOOL_GATE_SIM = $(POPPY) sim -nospecify -f $(1) --top $(2) --seed $(3)

# $(1) run folder of the unit's layout synthesis, $(2) the routed netlist, $(3) wall budget in
# seconds, $(4) result file, $(5) memory budget in GB (EQ_RSS_GB if empty). The job is the
# synthesis run's own with the routed netlist, copied into eq/, as the second design. The flow
# writes that netlist without its physical-only cells (tap, fill and decap cells, which have no
# Liberty view), and every other cell must be in the job's Liberty files, or eqcheck refuses the
# netlist. Verdicts as for TOOL_EQCHECK.
TOOL_EQCHECK_ROUTED = dir=$$(realpath $(1)); unit=$$(basename $$dir); \
  cp $(2) $$dir/eq/routed.v; \
  { sed -e "s|'eq/$$unit.v'|'eq/routed.v'|" -e "s|'eq/report.json'|'eq/routed_report.json'|" $$dir/eq.yaml; \
    echo "budget_wall_s: $(3)"; echo "threads: $(EQ_THREADS)"; echo "budget_rss_gb: $(or $(5),$(EQ_RSS_GB))"; \
    echo "log_file: 'eq/routed_eqcheck.log'"; } > $$dir/eq_routed.yaml; \
  grep -q "'eq/routed.v'" $$dir/eq_routed.yaml || { echo "$$unit: job without the routed netlist" | tee $(4); exit 1; }; \
  start=$$(date +%s); \
  ( cd $$dir && timeout $$(( $(3) + 300 )) $(EQCHECK) --config eq_routed.yaml > eq/routed_run.log 2>&1 ); code=$$?; \
  $(EQ_VERDICT); \
  echo "$$unit routed: $$verdict (exit $$code, $$(( $$(date +%s) - start )) s)" | tee $(4); \
  grep -h 'Verdict' $$dir/eq/routed_run.log | tail -1 | sed 's/^.*Verdict/  Verdict/'; \
  [ $$code -eq 0 ]

# $(1) run folder of a unit checked with boxes, $(2) a box, $(3) run folder of the part that the
# box stands for, $(4) the part. Passes only if the box of the reference has exactly the port
# declarations, in order, of the part's own reference.
TOOL_EQ_BOX_PINS = pins() { awk -v name="$$1" '$$1 == "module" { inside = index($$2, name "(") == 1 } \
    inside && ($$1 == "input" || $$1 == "output" || $$1 == "inout") { print } \
    $$1 == "endmodule" { inside = 0 }' "$$2"; }; \
  box_pins=$$(pins "$(2)" "$(1)/eq/ref.v.boxes"); part_pins=$$(pins "$(4)" "$(3)/eq/ref.v"); \
  [ -n "$$box_pins" ] && [ "$$box_pins" = "$$part_pins" ] || { echo "$(2): its pins differ from the ports of $(4)"; false; }

# $(1) run folder of the unit's layout synthesis, $(2) the routed netlist, $(3) wall budget in
# seconds, $(4) result file, $(5) memory budget in GB (EQ_RSS_GB if empty). The gate form of the
# routed check, for units whose RTL is proved by parts: the netlist that the layout read (its
# synthesis run, or the join of the part runs) is the golden and the routed netlist the candidate,
# register by register (mode strict), because the layout adds buffers and resizes cells but moves
# no register. A hierarchical golden is compared on its flat names, which are those that the
# router writes. Verdicts as for TOOL_EQCHECK.
TOOL_EQCHECK_GATES = dir=$$(realpath $(1)); unit=$$(basename $$dir); \
  cmp -s $$dir/$$unit.v $$dir/eq/$$unit.v || { echo "$$unit routed: eq/$$unit.v is not the run's netlist" | tee $(4); exit 1; }; \
  cp $(2) $$dir/eq/routed.v; \
  { echo "input_paths:"; echo "  - ['eq/$$unit.v', 'eq/ref.v.boxes']"; echo "  - ['eq/routed.v', 'eq/ref.v.boxes']"; \
    grep -E '^(verilog_design[12]_top|liberty_files|clock|control_rule):' $$dir/eq.yaml; \
    echo "mode: strict"; echo "registers: paired"; echo "coarse_cells: false"; \
    echo "report_json: 'eq/gates_report.json'"; echo "budget_wall_s: $(3)"; echo "threads: $(EQ_THREADS)"; \
    echo "budget_rss_gb: $(or $(5),$(EQ_RSS_GB))"; echo "log_file: 'eq/gates_eqcheck.log'"; } > $$dir/eq_gates.yaml; \
  start=$$(date +%s); \
  ( cd $$dir && timeout $$(( $(3) + 300 )) $(EQCHECK) --config eq_gates.yaml > eq/gates_run.log 2>&1 ); code=$$?; \
  $(EQ_VERDICT); \
  echo "$$unit routed, against its netlist: $$verdict (exit $$code, $$(( $$(date +%s) - start )) s)" | tee $(4); \
  grep -h 'Verdict' $$dir/eq/gates_run.log | tail -1 | sed 's/^.*Verdict/  Verdict/'; \
  [ $$code -eq 0 ]
