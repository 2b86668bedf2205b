[tasks]
prove
order
cover

[options]
prove: mode prove
order: mode prove
cover: mode cover
cover: depth 110
multiclock on
timeout 2400

[engines]
prove: abc pdr
order: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal wt_formal_past.v
read_slang --ignore-assertions -D WT_FORMAL_TAPS wt_sync.sv wt_rst_sync.sv wt_ram_2clk.sv wt_cdc_fifo.sv wt_cdc_handshake.sv wt_csr_reset.sv wt_cdc_reset_props.sv --top wt_cdc_reset_taps
prove: read_slang -D WT_FORMAL wt_cdc_fifo_props.sv wt_cdc_reset_props.sv --top wt_cdc_reset_formal
order: read_slang -D WT_FORMAL -D WT_FORMAL_ORDER wt_cdc_fifo_props.sv wt_cdc_reset_props.sv --top wt_cdc_reset_formal
cover: read_slang -D WT_FORMAL wt_cdc_fifo_props.sv wt_cdc_reset_props.sv --top wt_cdc_reset_formal
prep -top wt_cdc_reset_formal

[files]
../../rtl/wt_sync.sv
../../rtl/wt_rst_sync.sv
../../rtl/wt_ram_2clk.sv
../../rtl/wt_cdc_fifo.sv
../../rtl/wt_cdc_handshake.sv
../../rtl/wt_csr_reset.sv
wt_cdc_fifo_props.sv
wt_cdc_reset_props.sv
wt_formal_past.v
