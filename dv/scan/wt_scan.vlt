`verilator_config
// The shared package declares constants for every unit; a single unit leaves most of them unused.
lint_off -rule UNUSEDPARAM -file "*wt_pkg.sv"
