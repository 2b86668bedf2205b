// Stand-in for the H2C channel of the DMA unit, whose pins go to a box.
module wt_dma_h2c
  import wt_pkg::*;
#(
    parameter type         fifo_t     = wt_fifo_t,
    parameter type         out_t      = wt_fifo_t,
    parameter int unsigned CHAN       = 0,
    parameter int unsigned FIFO_WORDS = 512,
    parameter int unsigned INFO_DEPTH = 16,
    parameter int unsigned DESC_DEPTH = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  wt_link_t               link,
    input  logic            [63:0] ring_base,
    input  logic            [ 3:0] ring_size,
    input  logic            [15:0] tail,
    input  logic                   run,
    input  logic                   abort_cmd,
    input  logic                   clear_cmd,
    input  logic                   wb_en,
    input  logic            [63:0] wb_addr,
    input  logic                   head_we,
    input  logic            [15:0] head_wdata,
    output logic            [15:0] head,
    output logic            [ 1:0] state,
    output wt_dma_cause_e          cause,
    output logic            [ 1:0] irq_events,
    output wt_dma_rd_req_t         rd_req,
    input  logic                   rd_grant,
    input  wt_dma_rd_data_t        rd_data,
    output wt_dma_wr_req_t         wr_req,
    input  logic                   wr_grant,
    output wt_dma_wr_beat_t        wr_beat,
    input  logic                   wr_pop,
    output logic                   chan_stop,
    input  wt_dma_err_t            chan_err,
    input  logic                   chan_drained,
    output out_t                   h2c,
    input  logic                   h2c_ready
);

  // BOXES
  if (CHAN == 0) begin : g_chan0
    if (type(fifo_t) != type(wt_fifo_t) ||
        type(out_t) != type(wt_stream_t) ||
        CHAN != 0 ||
        FIFO_WORDS != 128 ||
        INFO_DEPTH != 16 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_h2c: no box for these parameters");
    end

    wt_dma_h2c0_box u_box (
        .clk(clk),
        .rst_n(rst_n),
        .link(link),
        .ring_base(ring_base),
        .ring_size(ring_size),
        .tail(tail),
        .run(run),
        .abort_cmd(abort_cmd),
        .clear_cmd(clear_cmd),
        .wb_en(wb_en),
        .wb_addr(wb_addr),
        .head_we(head_we),
        .head_wdata(head_wdata),
        .head(head),
        .state(state),
        .cause(cause),
        .irq_events(irq_events),
        .rd_req(rd_req),
        .rd_grant(rd_grant),
        .rd_data(rd_data),
        .wr_req(wr_req),
        .wr_grant(wr_grant),
        .wr_beat(wr_beat),
        .wr_pop(wr_pop),
        .chan_stop(chan_stop),
        .chan_err(chan_err),
        .chan_drained(chan_drained),
        .h2c(h2c),
        .h2c_ready(h2c_ready)
    );
  end else if (CHAN == 1) begin : g_chan1
    if (type(fifo_t) != type(wt_fifo_t) ||
        type(out_t) != type(wt_fifo_t) ||
        CHAN != 1 ||
        FIFO_WORDS != 512 ||
        INFO_DEPTH != 16 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_h2c: no box for these parameters");
    end

    wt_dma_h2c1_box u_box (
        .clk(clk),
        .rst_n(rst_n),
        .link(link),
        .ring_base(ring_base),
        .ring_size(ring_size),
        .tail(tail),
        .run(run),
        .abort_cmd(abort_cmd),
        .clear_cmd(clear_cmd),
        .wb_en(wb_en),
        .wb_addr(wb_addr),
        .head_we(head_we),
        .head_wdata(head_wdata),
        .head(head),
        .state(state),
        .cause(cause),
        .irq_events(irq_events),
        .rd_req(rd_req),
        .rd_grant(rd_grant),
        .rd_data(rd_data),
        .wr_req(wr_req),
        .wr_grant(wr_grant),
        .wr_beat(wr_beat),
        .wr_pop(wr_pop),
        .chan_stop(chan_stop),
        .chan_err(chan_err),
        .chan_drained(chan_drained),
        .h2c(h2c),
        .h2c_ready(h2c_ready)
    );
  end else if (CHAN == 2) begin : g_chan2
    if (type(fifo_t) != type(wt_fifo_t) ||
        type(out_t) != type(wt_fifo_t) ||
        CHAN != 2 ||
        FIFO_WORDS != 512 ||
        INFO_DEPTH != 16 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_h2c: no box for these parameters");
    end

    wt_dma_h2c2_box u_box (
        .clk(clk),
        .rst_n(rst_n),
        .link(link),
        .ring_base(ring_base),
        .ring_size(ring_size),
        .tail(tail),
        .run(run),
        .abort_cmd(abort_cmd),
        .clear_cmd(clear_cmd),
        .wb_en(wb_en),
        .wb_addr(wb_addr),
        .head_we(head_we),
        .head_wdata(head_wdata),
        .head(head),
        .state(state),
        .cause(cause),
        .irq_events(irq_events),
        .rd_req(rd_req),
        .rd_grant(rd_grant),
        .rd_data(rd_data),
        .wr_req(wr_req),
        .wr_grant(wr_grant),
        .wr_beat(wr_beat),
        .wr_pop(wr_pop),
        .chan_stop(chan_stop),
        .chan_err(chan_err),
        .chan_drained(chan_drained),
        .h2c(h2c),
        .h2c_ready(h2c_ready)
    );
  end else if (CHAN == 3) begin : g_chan3
    if (type(fifo_t) != type(wt_fifo_t) ||
        type(out_t) != type(wt_fifo_t) ||
        CHAN != 3 ||
        FIFO_WORDS != 512 ||
        INFO_DEPTH != 16 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_h2c: no box for these parameters");
    end

    wt_dma_h2c3_box u_box (
        .clk(clk),
        .rst_n(rst_n),
        .link(link),
        .ring_base(ring_base),
        .ring_size(ring_size),
        .tail(tail),
        .run(run),
        .abort_cmd(abort_cmd),
        .clear_cmd(clear_cmd),
        .wb_en(wb_en),
        .wb_addr(wb_addr),
        .head_we(head_we),
        .head_wdata(head_wdata),
        .head(head),
        .state(state),
        .cause(cause),
        .irq_events(irq_events),
        .rd_req(rd_req),
        .rd_grant(rd_grant),
        .rd_data(rd_data),
        .wr_req(wr_req),
        .wr_grant(wr_grant),
        .wr_beat(wr_beat),
        .wr_pop(wr_pop),
        .chan_stop(chan_stop),
        .chan_err(chan_err),
        .chan_drained(chan_drained),
        .h2c(h2c),
        .h2c_ready(h2c_ready)
    );
  end else begin : g_none
    $error("wt_dma_h2c: no box for channel %0d", CHAN);
  end

endmodule
