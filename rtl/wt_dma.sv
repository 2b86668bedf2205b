// DMA unit: descriptor-ring channels, registers, MSI-X and the engine.
module wt_dma
  import wt_pkg::*;
#(
    // The DMA has no size options, so it takes the configuration only for a uniform interface.
    /* verilator lint_off UNUSEDPARAM */
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type req_beat_t = wt_req_beat_t,
    parameter type cpl_beat_t = wt_cpl_beat_t,
    parameter type stream_t = wt_stream_t,
    parameter type fifo_t = wt_fifo_t,
    parameter type reg_req_t = wt_reg_req_t,
    parameter type reg_rsp_t = wt_reg_rsp_t
) (
    input  logic             clk,
    input  logic             rst_n,
    output req_beat_t        rq,
    input  logic             rq_ready,
    input  cpl_beat_t        rc,
    output logic             rc_ready,
    input  wt_credit_t       credit,
    input  wt_link_t         link,
    input  reg_req_t         reg_req,
    output reg_rsp_t         reg_rsp,
    output stream_t          h2c_table,
    input  logic             h2c_table_ready,
    output fifo_t      [3:1] h2c,
    input  logic       [3:1] h2c_ready,
    input  stream_t          c2h_event,
    output logic             c2h_event_ready,
    input  stream_t          c2h_capture,
    output logic             c2h_capture_ready,
    input  fifo_t      [3:2] c2h,
    output logic       [3:2] c2h_ready,
    input  logic             err_event
);

  localparam int unsigned CHANS = WT_DMA_CHANS;
  localparam int unsigned DIR_CHANS = CHANS / 2;
  localparam int unsigned VECTORS = WT_DMA_VECTORS;
  localparam int unsigned SOURCES = WT_DMA_SOURCES;
  localparam int unsigned ENTRY_W = $clog2(VECTORS);
  localparam int unsigned ERR_VECTOR = VECTORS - 1;
  // At one beat a cycle a FIFO port needs 12 descriptors of 800 bytes in hand or in flight to
  // cover a 1 us fetch, and room for the next fetch of four beside them.
  localparam int unsigned FIFO_DESC_DEPTH = 16;
  // With 256-byte writes a C2H FIFO port writes a buffer of 800 bytes at any address in four or
  // five writes, so a queue of 8 writes holds less than its data FIFO and a 16 KB burst into such
  // buffers with WB_EN dropped ready. With 16 the data FIFO fills first.
  localparam int unsigned FIFO_JOB_DEPTH = 16;

  // HOST SIDEBAND
  // Credits and link settings are registered here, so no input port reaches the tag entries or
  // the request load. The requester allows for the cycle this adds to the credit levels.
  wt_credit_t credit_q;
  wt_link_t   link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      link_q   <= '0;
    end else begin
      credit_q <= credit;
      link_q   <= link;
    end
  end

  // REGISTERS
  logic [CHANS-1:0][63:0] ring_base;
  logic [CHANS-1:0][3:0] ring_size;
  logic [CHANS-1:0][15:0] tail;
  logic [CHANS-1:0] run;
  logic [CHANS-1:0] irq_enable;
  logic [CHANS-1:0] wb_en;
  logic [CHANS-1:0][63:0] wb_addr;
  logic [CHANS-1:0][15:0] irq_count;
  logic [CHANS-1:0][15:0] irq_time;
  logic [CHANS-1:0] abort_cmd;
  logic [CHANS-1:0] clear_cmd;
  logic [CHANS-1:0] head_we;
  logic [15:0] head_wdata;
  logic [CHANS-1:0][15:0] head;
  logic [CHANS-1:0][1:0] state;
  wt_dma_cause_e [CHANS-1:0] cause;
  logic [CHANS-1:0][1:0] irq_events;
  logic tick;
  wt_dma_cfg_t cfg;
  wt_dma_stat_t stat;
  logic err_enable;
  logic [15:0] err_count;
  logic [15:0] err_time;
  logic table_write;
  logic [ENTRY_W-1:0] table_entry;
  logic table_word;
  logic [7:0] table_be;
  logic [63:0] table_wdata;
  logic [63:0] table_rdata;
  logic [VECTORS-1:0] pba;

  // ENGINE PORTS
  wt_dma_rd_req_t [CHANS-1:0] rd_req;
  logic [CHANS-1:0] rd_grant;
  wt_dma_rd_data_t rd_data;
  wt_dma_wr_req_t [SOURCES-1:0] wr_req;
  logic [SOURCES-1:0] wr_grant;
  wt_dma_wr_beat_t [SOURCES-1:0] wr_beat;
  logic [SOURCES-1:0] wr_pop;
  logic [CHANS-1:0] chan_stop;
  wt_dma_err_t [CHANS-1:0] chan_err;
  logic [CHANS-1:0][5:0] chan_tags;
  logic [CHANS-1:0] chan_drained;

  wt_dma_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .tail(tail),
      .run(run),
      .irq_enable(irq_enable),
      .wb_en(wb_en),
      .wb_addr(wb_addr),
      .irq_count(irq_count),
      .irq_time(irq_time),
      .abort_cmd(abort_cmd),
      .clear_cmd(clear_cmd),
      .head_we(head_we),
      .head_wdata(head_wdata),
      .head(head),
      .state(state),
      .cause(cause),
      .tags(chan_tags),
      .cfg(cfg),
      .err_enable(err_enable),
      .err_count(err_count),
      .err_time(err_time),
      .stat(stat),
      .table_write(table_write),
      .table_entry(table_entry),
      .table_word(table_word),
      .table_be(table_be),
      .table_wdata(table_wdata),
      .table_rdata(table_rdata),
      .pba(pba)
  );

  // CHANNELS
  for (genvar c = 0; c < DIR_CHANS; c++) begin : g_h2c
    if (c == 0) begin : g_table
      // The table loader takes 8 bytes a cycle, so H2C0 needs no more than 4 KB of read data.
      wt_dma_h2c #(
          .fifo_t(fifo_t),
          .out_t(stream_t),
          .CHAN(0),
          .FIFO_WORDS(128)
      ) u_h2c (
          .clk(clk),
          .rst_n(rst_n),
          .link(link_q),
          .ring_base(ring_base[0]),
          .ring_size(ring_size[0]),
          .tail(tail[0]),
          .run(run[0]),
          .abort_cmd(abort_cmd[0]),
          .clear_cmd(clear_cmd[0]),
          .wb_en(wb_en[0]),
          .wb_addr(wb_addr[0]),
          .head_we(head_we[0]),
          .head_wdata(head_wdata),
          .head(head[0]),
          .state(state[0]),
          .cause(cause[0]),
          .irq_events(irq_events[0]),
          .rd_req(rd_req[0]),
          .rd_grant(rd_grant[0]),
          .rd_data(rd_data),
          .wr_req(wr_req[0]),
          .wr_grant(wr_grant[0]),
          .wr_beat(wr_beat[0]),
          .wr_pop(wr_pop[0]),
          .chan_stop(chan_stop[0]),
          .chan_err(chan_err[0]),
          .chan_drained(chan_drained[0]),
          .h2c(h2c_table),
          .h2c_ready(h2c_table_ready)
      );
    end else begin : g_fifo
      wt_dma_h2c #(
          .fifo_t(fifo_t),
          .out_t(fifo_t),
          .CHAN(c),
          .DESC_DEPTH(FIFO_DESC_DEPTH)
      ) u_h2c (
          .clk(clk),
          .rst_n(rst_n),
          .link(link_q),
          .ring_base(ring_base[c]),
          .ring_size(ring_size[c]),
          .tail(tail[c]),
          .run(run[c]),
          .abort_cmd(abort_cmd[c]),
          .clear_cmd(clear_cmd[c]),
          .wb_en(wb_en[c]),
          .wb_addr(wb_addr[c]),
          .head_we(head_we[c]),
          .head_wdata(head_wdata),
          .head(head[c]),
          .state(state[c]),
          .cause(cause[c]),
          .irq_events(irq_events[c]),
          .rd_req(rd_req[c]),
          .rd_grant(rd_grant[c]),
          .rd_data(rd_data),
          .wr_req(wr_req[c]),
          .wr_grant(wr_grant[c]),
          .wr_beat(wr_beat[c]),
          .wr_pop(wr_pop[c]),
          .chan_stop(chan_stop[c]),
          .chan_err(chan_err[c]),
          .chan_drained(chan_drained[c]),
          .h2c(h2c[c]),
          .h2c_ready(h2c_ready[c])
      );
    end
  end

  for (genvar c = 0; c < DIR_CHANS; c++) begin : g_c2h
    if (c == 0) begin : g_event
      wt_dma_c2h #(
          .in_t(stream_t),
          .CHAN(c)
      ) u_c2h (
          .clk(clk),
          .rst_n(rst_n),
          .link(link_q),
          .ring_base(ring_base[DIR_CHANS+c]),
          .ring_size(ring_size[DIR_CHANS+c]),
          .tail(tail[DIR_CHANS+c]),
          .run(run[DIR_CHANS+c]),
          .abort_cmd(abort_cmd[DIR_CHANS+c]),
          .clear_cmd(clear_cmd[DIR_CHANS+c]),
          .wb_en(wb_en[DIR_CHANS+c]),
          .wb_addr(wb_addr[DIR_CHANS+c]),
          .head_we(head_we[DIR_CHANS+c]),
          .head_wdata(head_wdata),
          .irq_time(irq_time[DIR_CHANS+c]),
          .tick(tick),
          .head(head[DIR_CHANS+c]),
          .state(state[DIR_CHANS+c]),
          .cause(cause[DIR_CHANS+c]),
          .irq_events(irq_events[DIR_CHANS+c]),
          .rd_req(rd_req[DIR_CHANS+c]),
          .rd_grant(rd_grant[DIR_CHANS+c]),
          .rd_data(rd_data),
          .wr_req(wr_req[DIR_CHANS+c]),
          .wr_grant(wr_grant[DIR_CHANS+c]),
          .wr_beat(wr_beat[DIR_CHANS+c]),
          .wr_pop(wr_pop[DIR_CHANS+c]),
          .chan_stop(chan_stop[DIR_CHANS+c]),
          .chan_err(chan_err[DIR_CHANS+c]),
          .chan_drained(chan_drained[DIR_CHANS+c]),
          .c2h(c2h_event),
          .c2h_ready(c2h_event_ready)
      );
    end else if (c == 1) begin : g_capture
      wt_dma_c2h #(
          .in_t(stream_t),
          .CHAN(c)
      ) u_c2h (
          .clk(clk),
          .rst_n(rst_n),
          .link(link_q),
          .ring_base(ring_base[DIR_CHANS+c]),
          .ring_size(ring_size[DIR_CHANS+c]),
          .tail(tail[DIR_CHANS+c]),
          .run(run[DIR_CHANS+c]),
          .abort_cmd(abort_cmd[DIR_CHANS+c]),
          .clear_cmd(clear_cmd[DIR_CHANS+c]),
          .wb_en(wb_en[DIR_CHANS+c]),
          .wb_addr(wb_addr[DIR_CHANS+c]),
          .head_we(head_we[DIR_CHANS+c]),
          .head_wdata(head_wdata),
          .irq_time(irq_time[DIR_CHANS+c]),
          .tick(tick),
          .head(head[DIR_CHANS+c]),
          .state(state[DIR_CHANS+c]),
          .cause(cause[DIR_CHANS+c]),
          .irq_events(irq_events[DIR_CHANS+c]),
          .rd_req(rd_req[DIR_CHANS+c]),
          .rd_grant(rd_grant[DIR_CHANS+c]),
          .rd_data(rd_data),
          .wr_req(wr_req[DIR_CHANS+c]),
          .wr_grant(wr_grant[DIR_CHANS+c]),
          .wr_beat(wr_beat[DIR_CHANS+c]),
          .wr_pop(wr_pop[DIR_CHANS+c]),
          .chan_stop(chan_stop[DIR_CHANS+c]),
          .chan_err(chan_err[DIR_CHANS+c]),
          .chan_drained(chan_drained[DIR_CHANS+c]),
          .c2h(c2h_capture),
          .c2h_ready(c2h_capture_ready)
      );
    end else begin : g_fifo
      wt_dma_c2h #(
          .in_t(fifo_t),
          .CHAN(c),
          .JOB_DEPTH(FIFO_JOB_DEPTH),
          .DESC_DEPTH(FIFO_DESC_DEPTH)
      ) u_c2h (
          .clk(clk),
          .rst_n(rst_n),
          .link(link_q),
          .ring_base(ring_base[DIR_CHANS+c]),
          .ring_size(ring_size[DIR_CHANS+c]),
          .tail(tail[DIR_CHANS+c]),
          .run(run[DIR_CHANS+c]),
          .abort_cmd(abort_cmd[DIR_CHANS+c]),
          .clear_cmd(clear_cmd[DIR_CHANS+c]),
          .wb_en(wb_en[DIR_CHANS+c]),
          .wb_addr(wb_addr[DIR_CHANS+c]),
          .head_we(head_we[DIR_CHANS+c]),
          .head_wdata(head_wdata),
          .irq_time(irq_time[DIR_CHANS+c]),
          .tick(tick),
          .head(head[DIR_CHANS+c]),
          .state(state[DIR_CHANS+c]),
          .cause(cause[DIR_CHANS+c]),
          .irq_events(irq_events[DIR_CHANS+c]),
          .rd_req(rd_req[DIR_CHANS+c]),
          .rd_grant(rd_grant[DIR_CHANS+c]),
          .rd_data(rd_data),
          .wr_req(wr_req[DIR_CHANS+c]),
          .wr_grant(wr_grant[DIR_CHANS+c]),
          .wr_beat(wr_beat[DIR_CHANS+c]),
          .wr_pop(wr_pop[DIR_CHANS+c]),
          .chan_stop(chan_stop[DIR_CHANS+c]),
          .chan_err(chan_err[DIR_CHANS+c]),
          .chan_drained(chan_drained[DIR_CHANS+c]),
          .c2h(c2h[c]),
          .c2h_ready(c2h_ready[c])
      );
    end
  end

  // MSI-X
  logic [VECTORS-1:0][1:0] vector_events;
  logic [VECTORS-1:0] vector_enable;
  logic [VECTORS-1:0][15:0] vector_count;
  logic [VECTORS-1:0][15:0] vector_time;

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      vector_events[c] = irq_events[c];
      vector_enable[c] = irq_enable[c];
      vector_count[c]  = irq_count[c];
      vector_time[c]   = irq_time[c];
    end
    vector_events[ERR_VECTOR] = {1'b0, err_event};
    vector_enable[ERR_VECTOR] = err_enable;
    vector_count[ERR_VECTOR]  = err_count;
    vector_time[ERR_VECTOR]   = err_time;
  end

  wt_dma_msix u_msix (
      .clk(clk),
      .rst_n(rst_n),
      .link(link_q),
      .tick_cycles(cfg.tick),
      .tick(tick),
      .events(vector_events),
      .irq_enable(vector_enable),
      .count_threshold(vector_count),
      .time_threshold(vector_time),
      .table_write(table_write),
      .table_entry(table_entry),
      .table_word(table_word),
      .table_be(table_be),
      .table_wdata(table_wdata),
      .table_rdata(table_rdata),
      .pba(pba),
      .wr_req(wr_req[SOURCES-1]),
      .wr_grant(wr_grant[SOURCES-1]),
      .wr_beat(wr_beat[SOURCES-1]),
      .wr_pop(wr_pop[SOURCES-1])
  );

  // ENGINE
  wt_dma_engine #(
      .req_beat_t(req_beat_t),
      .cpl_beat_t(cpl_beat_t)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .rq(rq),
      .rq_ready(rq_ready),
      .rc(rc),
      .rc_ready(rc_ready),
      .credit(credit_q),
      .link(link_q),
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

  // ASSERTIONS
  logic [  CHANS-1:0] rd_asked;
  logic [SOURCES-1:0] wr_asked;

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      rd_asked[c] = rd_req[c].valid;
    end
    for (int s = 0; s < SOURCES; s++) begin
      wr_asked[s] = wr_req[s].valid;
    end
  end

  // The credit rule on the port levels: each TLP is covered by the levels less what was sent in
  // the previous cycle.
  logic [7:0] tlp_nph;
  logic [7:0] tlp_ph;
  logic [11:0] tlp_pd;
  logic [7:0] sent_nph_q;
  logic [7:0] sent_ph_q;
  logic [11:0] sent_pd_q;
  logic tlp_sent;

  assign tlp_sent = rq.valid && rq_ready && rq.sop;
  assign tlp_nph = 8'(tlp_sent && (rq.hdr.kind == WT_TLP_MRD));
  assign tlp_ph = 8'(tlp_sent && (rq.hdr.kind == WT_TLP_MWR));
  assign tlp_pd = (tlp_sent && (rq.hdr.kind == WT_TLP_MWR)) ? 12'((13'(rq.hdr.dwords) + 13'd3) >> 2) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_nph_q <= '0;
      sent_ph_q  <= '0;
      sent_pd_q  <= '0;
    end else begin
      sent_nph_q <= tlp_nph;
      sent_ph_q  <= tlp_ph;
      sent_pd_q  <= tlp_pd;
    end
  end

  a_credit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      tlp_sent |-> ((tlp_nph == '0) || (32'(credit.nonposted_hdr) >= 32'(sent_nph_q) + 32'(tlp_nph))) &&
      ((tlp_ph == '0) || (32'(credit.posted_hdr) >= 32'(sent_ph_q) + 32'(tlp_ph))) &&
      ((tlp_pd == '0) || (32'(credit.posted_data) >= 32'(sent_pd_q) + 32'(tlp_pd))))
  else $error("wt_dma: TLP sent without the credits it needs");

  a_rd_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant & ~rd_asked) == '0)
  else $error("wt_dma: read grant without a request");

  a_wr_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_grant & ~wr_asked) == '0)
  else $error("wt_dma: write grant without a request");

endmodule
