[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
multiclock on
timeout 900

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -D WT_FORMAL_TAPS wt_sync.sv wt_ram_2clk.sv wt_cdc_fifo.sv wt_cdc_fifo_props.sv --top wt_cdc_fifo_taps
read_slang -D WT_FORMAL wt_cdc_fifo_props.sv --top wt_cdc_fifo_formal
prep -top wt_cdc_fifo_formal

[files]
../../rtl/wt_sync.sv
../../rtl/wt_ram_2clk.sv
../../rtl/wt_cdc_fifo.sv
wt_cdc_fifo_props.sv
