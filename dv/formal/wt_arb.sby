[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 8
timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --ignore-assertions --unroll-limit 100000 -D WT_FORMAL_TAPS wt_pkg.sv wt_arb_run.sv wt_arb_gap.sv wt_arb_cmp.sv wt_arb_place.sv wt_arb_slots.sv wt_arb_events.sv wt_arb_window.sv wt_arb_seq.sv wt_arb.sv wt_arb_props.sv --top wt_arb_taps
read_slang -D WT_FORMAL wt_pkg.sv wt_arb_props.sv --top wt_arb_formal
prep -top wt_arb_formal

[files]
../../rtl/wt_pkg.sv
../../rtl/wt_arb_run.sv
../../rtl/wt_arb_gap.sv
../../rtl/wt_arb_cmp.sv
../../rtl/wt_arb_place.sv
../../rtl/wt_arb_slots.sv
../../rtl/wt_arb_events.sv
../../rtl/wt_arb_window.sv
../../rtl/wt_arb_seq.sv
../../rtl/wt_arb.sv
wt_arb_props.sv
