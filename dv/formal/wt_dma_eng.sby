[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions -D WT_FORMAL_TAPS wt_pkg.sv wt_dma_eng_pkg.sv wt_dma_eng_tags.sv wt_dma_eng_cpl.sv wt_dma_eng_drain.sv wt_dma_eng_props.sv --top wt_dma_eng_taps
read_slang -D WT_FORMAL wt_pkg.sv wt_dma_eng_pkg.sv wt_dma_eng_props.sv --top wt_dma_eng_formal
prep -top wt_dma_eng_formal

[files]
../../rtl/wt_pkg.sv
../../rtl/wt_dma_eng_pkg.sv
../../rtl/wt_dma_eng_tags.sv
../../rtl/wt_dma_eng_cpl.sv
../../rtl/wt_dma_eng_drain.sv
wt_dma_eng_props.sv
