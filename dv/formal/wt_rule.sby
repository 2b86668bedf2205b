[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -D WT_FORMAL_TAPS wt_pkg.sv wt_rule_group.sv wt_rule_fire.sv wt_rule.sv wt_rule_props.sv --top wt_rule_taps
read_slang -D WT_FORMAL wt_pkg.sv wt_rule_props.sv --top wt_rule_formal
prep -top wt_rule_formal

[files]
../../rtl/wt_pkg.sv
../../rtl/wt_rule_group.sv
../../rtl/wt_rule_fire.sv
../../rtl/wt_rule.sv
wt_rule_props.sv
