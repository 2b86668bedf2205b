# Part runs of the DMA unit, with the module of each run where it differs from the run's name
# and the parameters that the unit gives it. Parameters not named keep their defaults.
EQ_BOXES_wt_dma := wt_dma_regs wt_dma_msix wt_dma_engine wt_dma_h2c0 wt_dma_h2c1 wt_dma_h2c2 \
  wt_dma_h2c3 wt_dma_c2h0 wt_dma_c2h1 wt_dma_c2h2 wt_dma_c2h3

# H2C channels
EQ_TOP_wt_dma_h2c0 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c0 := out_t=wt_pkg::wt_stream_t CHAN=0 FIFO_WORDS=128
EQ_TOP_wt_dma_h2c1 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c1 := CHAN=1 DESC_DEPTH=16
EQ_TOP_wt_dma_h2c2 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c2 := CHAN=2 DESC_DEPTH=16
EQ_TOP_wt_dma_h2c3 := wt_dma_h2c
EQ_PARAMS_wt_dma_h2c3 := CHAN=3 DESC_DEPTH=16

# C2H channels
EQ_TOP_wt_dma_c2h0 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h0 := in_t=wt_pkg::wt_stream_t CHAN=0
EQ_TOP_wt_dma_c2h1 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h1 := in_t=wt_pkg::wt_stream_t CHAN=1
EQ_TOP_wt_dma_c2h2 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h2 := CHAN=2 JOB_DEPTH=16 DESC_DEPTH=16
EQ_TOP_wt_dma_c2h3 := wt_dma_c2h
EQ_PARAMS_wt_dma_c2h3 := CHAN=3 JOB_DEPTH=16 DESC_DEPTH=16
