# Part runs of the units that are checked by their parts, written by dv/eq/standins.py.
EQ_BOXES_wt_ord += wt_ord_queue
EQ_TOP_wt_ord_queue := wt_ord_queue
EQ_STANDINS_wt_ord += wt_ord_queue
EQ_BOXES_wt_ord += wt_ord_stream
EQ_TOP_wt_ord_stream := wt_ord_stream
EQ_STANDINS_wt_ord += wt_ord_stream
EQ_BOXES_wt_ord += wt_ord_unret
EQ_TOP_wt_ord_unret := wt_ord_unret
EQ_STANDINS_wt_ord += wt_ord_unret
EQ_BOXES_wt_dma += wt_dma_regs
EQ_TOP_wt_dma_regs := wt_dma_regs
EQ_STANDINS_wt_dma += wt_dma_regs
EQ_BOXES_wt_dma += wt_dma_msix
EQ_TOP_wt_dma_msix := wt_dma_msix
EQ_STANDINS_wt_dma += wt_dma_msix
EQ_BOXES_wt_dma += wt_dma_engine
EQ_TOP_wt_dma_engine := wt_dma_engine
EQ_STANDINS_wt_dma += wt_dma_engine
EQ_BOXES_wt_dma += wt_dma_h2c0
EQ_TOP_wt_dma_h2c0 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c0 := out_t=wt_pkg::wt_stream_t CHAN=0 FIFO_WORDS=128
EQ_BOXES_wt_dma += wt_dma_h2c1
EQ_TOP_wt_dma_h2c1 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c1 := CHAN=1
EQ_BOXES_wt_dma += wt_dma_h2c2
EQ_TOP_wt_dma_h2c2 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c2 := CHAN=2
EQ_BOXES_wt_dma += wt_dma_h2c3
EQ_TOP_wt_dma_h2c3 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c3 := CHAN=3
EQ_STANDINS_wt_dma += wt_dma_h2c
EQ_BOXES_wt_dma += wt_dma_c2h0
EQ_TOP_wt_dma_c2h0 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h0 := in_t=wt_pkg::wt_stream_t CHAN=0
EQ_BOXES_wt_dma += wt_dma_c2h1
EQ_TOP_wt_dma_c2h1 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h1 := in_t=wt_pkg::wt_stream_t CHAN=1
EQ_BOXES_wt_dma += wt_dma_c2h2
EQ_TOP_wt_dma_c2h2 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h2 := CHAN=2
EQ_BOXES_wt_dma += wt_dma_c2h3
EQ_TOP_wt_dma_c2h3 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h3 := CHAN=3
EQ_STANDINS_wt_dma += wt_dma_c2h
