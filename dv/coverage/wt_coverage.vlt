`verilator_config
// Coverage exclusions of the design files, each with the reason it cannot be reached. The text
// after the last // is the start of the first excluded line, which the report checks, so an
// exclusion that no longer sits on its code fails the run. Verilator counts no concurrent
// assertion and no branch that ends in $error, $fatal or $stop, and the report leaves out each
// file's ASSERTIONS section, so assertion code needs no entry here.

// Constant function, called only to set the localparam HASH_MASKS at elaboration
coverage_off -file "*rtl/wt_scan_engine.sv" -lines 70-76 // function automatic bank_masks_t hash_masks

// Dead default, the four items above it name every value of wt_ord_winner_e
coverage_off -file "*rtl/wt_ord_start.sv" -lines 274-278 // default: begin

// Dead default, every source of work_mode holds a wt_ord_vec_e value, and 2'd3 is none
coverage_off -file "*rtl/wt_ord_expand.sv" -lines 184 // default: kind = WT_EV_QUEUE_FULL;
