// Pins of the engine of the DMA unit as a box.
module wt_dma_engine_box
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    output wt_req_beat_t                              rq,
    input  logic                                      rq_ready,
    input  wt_cpl_beat_t                              rc,
    output logic                                      rc_ready,
    input  wt_credit_t                                credit,
    input  wt_link_t                                  link,
    input  wt_dma_cfg_t                               cfg,
    output wt_dma_stat_t                              stat,
    input  wt_dma_rd_req_t  [  WT_DMA_CHANS-1:0]      rd_req,
    output logic            [  WT_DMA_CHANS-1:0]      rd_grant,
    output wt_dma_rd_data_t                           rd_data,
    input  wt_dma_wr_req_t  [WT_DMA_SOURCES-1:0]      wr_req,
    output logic            [WT_DMA_SOURCES-1:0]      wr_grant,
    input  wt_dma_wr_beat_t [WT_DMA_SOURCES-1:0]      wr_beat,
    output logic            [WT_DMA_SOURCES-1:0]      wr_pop,
    input  logic            [  WT_DMA_CHANS-1:0]      chan_stop,
    output wt_dma_err_t     [  WT_DMA_CHANS-1:0]      chan_err,
    output logic            [  WT_DMA_CHANS-1:0][5:0] chan_tags,
    output logic            [  WT_DMA_CHANS-1:0]      chan_drained
);
endmodule
