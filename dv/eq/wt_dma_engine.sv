// Stand-in for the engine of the DMA unit, whose pins go to a box.
module wt_dma_engine
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
#(
    parameter type req_beat_t = wt_req_beat_t,
    parameter type cpl_beat_t = wt_cpl_beat_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    output req_beat_t                                 rq,
    input  logic                                      rq_ready,
    input  cpl_beat_t                                 rc,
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

  // BOXES
  if (type(req_beat_t) != type(wt_req_beat_t) ||
      type(cpl_beat_t) != type(wt_cpl_beat_t)) begin : g_parameters
    $error("wt_dma_engine: no box for these parameters");
  end

  wt_dma_engine_box u_box (
      .clk(clk),
      .rst_n(rst_n),
      .rq(rq),
      .rq_ready(rq_ready),
      .rc(rc),
      .rc_ready(rc_ready),
      .credit(credit),
      .link(link),
      .cfg(cfg),
      .stat(stat),
      .rd_req(rd_req),
      .rd_grant(rd_grant),
      .rd_data(rd_data),
      .wr_req(wr_req),
      .wr_grant(wr_grant),
      .wr_beat(wr_beat),
      .wr_pop(wr_pop),
      .chan_stop(chan_stop),
      .chan_err(chan_err),
      .chan_tags(chan_tags),
      .chan_drained(chan_drained)
  );

endmodule
