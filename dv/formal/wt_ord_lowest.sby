[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D WT_FORMAL wt_pkg.sv wt_ord_pkg.sv wt_ord_lowest.sv wt_ord_lowest_props.sv --top wt_ord_lowest_formal
prep -top wt_ord_lowest_formal

[files]
../../rtl/wt_pkg.sv
../../rtl/wt_ord_pkg.sv
../../rtl/wt_ord_lowest.sv
wt_ord_lowest_props.sv
