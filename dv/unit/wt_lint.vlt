`verilator_config
// the shared package declares constants for every unit, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*/wt_pkg.sv"
