[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 9
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions -D WT_FORMAL_TAPS wt_pkg.sv wt_eq.sv wt_eq_props.sv --top wt_eq_taps
read_slang -D WT_FORMAL wt_pkg.sv wt_eq_props.sv --top wt_eq_formal
prep -top wt_eq_formal

[files]
../../rtl/wt_pkg.sv
../../rtl/wt_eq.sv
wt_eq_props.sv
