// Stand-in for the C2H channel of the DMA unit, whose pins go to a box.
module wt_dma_c2h
  import wt_pkg::*;
#(
    parameter type         in_t       = wt_fifo_t,
    parameter int unsigned CHAN       = 0,
    parameter int unsigned FIFO_WORDS = 64,
    parameter int unsigned PORT_WORDS = 64,
    parameter int unsigned JOB_DEPTH  = 8,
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
    input  logic            [15:0] irq_time,
    input  logic                   tick,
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
    input  in_t                    c2h,
    output logic                   c2h_ready
);

  // BOXES
  if (CHAN == 0) begin : g_chan0
    if (type(in_t) != type(wt_stream_t) ||
        CHAN != 0 ||
        FIFO_WORDS != 64 ||
        PORT_WORDS != 64 ||
        JOB_DEPTH != 8 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_c2h: no box for these parameters");
    end

    wt_dma_c2h0_box u_box (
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
        .irq_time(irq_time),
        .tick(tick),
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
        .c2h(c2h),
        .c2h_ready(c2h_ready)
    );
  end else if (CHAN == 1) begin : g_chan1
    if (type(in_t) != type(wt_stream_t) ||
        CHAN != 1 ||
        FIFO_WORDS != 64 ||
        PORT_WORDS != 64 ||
        JOB_DEPTH != 8 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_c2h: no box for these parameters");
    end

    wt_dma_c2h1_box u_box (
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
        .irq_time(irq_time),
        .tick(tick),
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
        .c2h(c2h),
        .c2h_ready(c2h_ready)
    );
  end else if (CHAN == 2) begin : g_chan2
    if (type(in_t) != type(wt_fifo_t) ||
        CHAN != 2 ||
        FIFO_WORDS != 64 ||
        PORT_WORDS != 64 ||
        JOB_DEPTH != 8 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_c2h: no box for these parameters");
    end

    wt_dma_c2h2_box u_box (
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
        .irq_time(irq_time),
        .tick(tick),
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
        .c2h(c2h),
        .c2h_ready(c2h_ready)
    );
  end else if (CHAN == 3) begin : g_chan3
    if (type(in_t) != type(wt_fifo_t) ||
        CHAN != 3 ||
        FIFO_WORDS != 64 ||
        PORT_WORDS != 64 ||
        JOB_DEPTH != 8 ||
        DESC_DEPTH != 8) begin : g_parameters
      $error("wt_dma_c2h: no box for these parameters");
    end

    wt_dma_c2h3_box u_box (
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
        .irq_time(irq_time),
        .tick(tick),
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
        .c2h(c2h),
        .c2h_ready(c2h_ready)
    );
  end else begin : g_none
    $error("wt_dma_c2h: no box for channel %0d", CHAN);
  end

endmodule
