[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions -D WT_FORMAL_TAPS wt_pkg.sv wt_disp_d2.sv wt_disp_map.sv wt_disp_plan.sv wt_disp_lane.sv wt_disp.sv wt_disp_props.sv --top wt_disp_taps
read_slang -D WT_FORMAL wt_pkg.sv wt_disp_props.sv --top wt_disp_formal
hierarchy -top wt_disp_formal
cutpoint wt_disp_taps/w:u_disp.g_lane*u_lane.grant
prep -top wt_disp_formal

[files]
../../rtl/wt_pkg.sv
../../rtl/wt_disp_d2.sv
../../rtl/wt_disp_map.sv
../../rtl/wt_disp_plan.sv
../../rtl/wt_disp_lane.sv
../../rtl/wt_disp.sv
wt_disp_props.sv
