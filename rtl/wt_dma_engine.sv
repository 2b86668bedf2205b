// DMA engine: requester, tag table, completion pipeline, reorder buffer and per-channel drain.
module wt_dma_engine
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
#(
    parameter type req_beat_t = wt_req_beat_t,
    parameter type cpl_beat_t = wt_cpl_beat_t
) (
    input logic clk,
    input logic rst_n,

    output req_beat_t  rq,
    input  logic       rq_ready,
    input  cpl_beat_t  rc,
    output logic       rc_ready,
    input  wt_credit_t credit,
    input  wt_link_t   link,

    input  wt_dma_cfg_t  cfg,
    output wt_dma_stat_t stat,

    // reads, 0 to 3 H2C0 to H2C3, 4 to 7 C2H0 to C2H3
    input  wt_dma_rd_req_t  [WT_DMA_CHANS-1:0] rd_req,
    output logic            [WT_DMA_CHANS-1:0] rd_grant,
    output wt_dma_rd_data_t                    rd_data,

    // writes, 0 to 7 the channels, 8 MSI-X
    input  wt_dma_wr_req_t  [WT_DMA_SOURCES-1:0] wr_req,
    output logic            [WT_DMA_SOURCES-1:0] wr_grant,
    input  wt_dma_wr_beat_t [WT_DMA_SOURCES-1:0] wr_beat,
    output logic            [WT_DMA_SOURCES-1:0] wr_pop,

    // channel state
    input  logic        [WT_DMA_CHANS-1:0]      chan_stop,
    output wt_dma_err_t [WT_DMA_CHANS-1:0]      chan_err,
    output logic        [WT_DMA_CHANS-1:0][5:0] chan_tags,
    output logic        [WT_DMA_CHANS-1:0]      chan_drained
);

  localparam int unsigned TickW = 10;
  localparam int unsigned CounterW = 32;
  localparam int unsigned QuarantineW = 24;

  // MICROSECOND TICK
  logic [TickW-1:0] tick_count_q;
  logic tick;

  assign tick = tick_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else if (tick) begin
      tick_count_q <= (cfg.tick == '0) ? '0 : cfg.tick - 1'b1;
    end else begin
      tick_count_q <= tick_count_q - 1'b1;
    end
  end

  // TIMER LOADS
  // The products follow a register write two cycles late, and a timer loaded meanwhile takes
  // the old value.
  logic [15:0] timeout_q;
  wt_dma_timer_t quarantine_ticks_q;
  wt_dma_timer_t malformed_ticks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q          <= '0;
      quarantine_ticks_q <= '0;
      malformed_ticks_q  <= '0;
    end else begin
      timeout_q <= cfg.timeout;
      quarantine_ticks_q <= WT_DMA_TIMER_W'(QuarantineW'(cfg.quarantine) * QuarantineW'(cfg.timeout));
      malformed_ticks_q <= quarantine_ticks_q + WT_DMA_TIMER_W'(timeout_q);
    end
  end

  // CHANNEL ERROR MASK
  // An error blocks the channel from its cycle on, until chan_stop has been high and low again.
  logic err_valid;
  wt_dma_chan_t err_chan;
  wt_dma_cause_e err_cause;
  logic [WT_DMA_CHANS-1:0] chan_timeout;
  logic [WT_DMA_CHANS-1:0] err_event;
  logic [WT_DMA_CHANS-1:0] err_mask_q;
  logic [WT_DMA_CHANS-1:0] stop_seen_q;
  logic [WT_DMA_CHANS-1:0] chan_block;
  wt_dma_err_t [WT_DMA_CHANS-1:0] chan_err_q;

  always_comb begin
    err_event = chan_timeout;
    if (err_valid) begin
      err_event[err_chan] = 1'b1;
    end
  end

  assign chan_block = chan_stop | err_mask_q | err_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_mask_q  <= '0;
      stop_seen_q <= '0;
      chan_err_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
        chan_err_q[c].valid <= err_event[c];
        chan_err_q[c].cause <= (err_valid && (err_chan == WT_DMA_CHAN_W'(c))) ? err_cause
                                                                              : WT_DMA_CAUSE_TIMEOUT;
        if (err_event[c]) begin
          err_mask_q[c]  <= 1'b1;
          stop_seen_q[c] <= chan_stop[c];
        end else if (err_mask_q[c] && chan_stop[c]) begin
          stop_seen_q[c] <= 1'b1;
        end else if (stop_seen_q[c] && !chan_stop[c]) begin
          err_mask_q[c]  <= 1'b0;
          stop_seen_q[c] <= 1'b0;
        end
      end
    end
  end

  assign chan_err = chan_err_q;

  // BLOCKS
  wt_dma_issue_t issue;
  logic free_any;
  wt_dma_index_t free_index;
  wt_dma_gen_t free_gen;
  wt_dma_tag_upd_t upd;
  logic [WT_DMA_TAGS-1:0] defer;
  logic [WT_DMA_TAGS-1:0] busy;
  logic [WT_DMA_TAGS-1:0] release_mask;
  wt_dma_tag_t [WT_DMA_TAGS-1:0] entry;
  logic [WT_DMA_TAGS-1:0] timeout_fire;
  wt_dma_count_t [WT_DMA_CHANS-1:0] live_count;
  wt_dma_count_t [WT_DMA_CHANS-1:0] queue_count;
  logic [WT_DMA_CHANS-1:0] delivering;
  logic [WT_DMA_CHANS-1:0] chan_room;
  logic dropped;
  logic poisoned;
  logic [WT_DMA_LANES-1:0] ram_we;
  wt_dma_ram_addr_t [WT_DMA_LANES-1:0] ram_waddr;
  logic [WT_DMA_LANES-1:0][31:0] ram_wdata;
  logic ram_re;
  wt_dma_ram_addr_t ram_raddr;
  logic [255:0] ram_rdata;

  always_comb begin
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      chan_room[c] = queue_count[c] < cfg.quota;
    end
  end

  wt_dma_eng_req #(
      .req_beat_t(req_beat_t)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .rq(rq),
      .rq_ready(rq_ready),
      .credit(credit),
      .link(link),
      .rd_req(rd_req),
      .rd_grant(rd_grant),
      .wr_req(wr_req),
      .wr_grant(wr_grant),
      .wr_beat(wr_beat),
      .wr_pop(wr_pop),
      .chan_block(chan_block),
      .chan_room(chan_room),
      .free_any(free_any),
      .free_index(free_index),
      .free_gen(free_gen),
      .issue(issue)
  );

  wt_dma_eng_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .timeout_ticks(timeout_q),
      .quarantine_ticks(quarantine_ticks_q),
      .malformed_ticks(malformed_ticks_q),
      .issue(issue),
      .free_any(free_any),
      .free_index(free_index),
      .free_gen(free_gen),
      .upd(upd),
      .defer(defer),
      .release_mask(release_mask),
      .entry(entry),
      .timeout_fire(timeout_fire),
      .chan_timeout(chan_timeout),
      .live_count(live_count)
  );

  wt_dma_eng_cpl #(
      .cpl_beat_t(cpl_beat_t)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .rc(rc),
      .rc_ready(rc_ready),
      .entry(entry),
      .upd(upd),
      .defer(defer),
      .busy(busy),
      .err_valid(err_valid),
      .err_chan(err_chan),
      .err_cause(err_cause),
      .dropped(dropped),
      .poisoned(poisoned),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  wt_dma_eng_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .entry(entry),
      .busy(busy),
      .discard(chan_stop | err_mask_q),
      .discard_now(chan_block),
      .release_mask(release_mask),
      .queue_count(queue_count),
      .delivering(delivering),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .rd_data(rd_data)
  );

  // REORDER BUFFER
  // One RAM per dword lane, so a completion that starts or ends inside a block writes only its
  // own dwords.
  for (genvar l = 0; l < WT_DMA_LANES; l++) begin : g_lane
    wt_ram_1r1w #(
        .DEPTH(WT_DMA_RAM_DEPTH),
        .WIDTH(32)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .we(ram_we[l]),
        .waddr(ram_waddr[l]),
        .wdata(ram_wdata[l]),
        .re(ram_re),
        .raddr(ram_raddr),
        .rdata(ram_rdata[32*l+:32])
    );
  end

  // CHANNEL STATUS
  always_comb begin
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      chan_tags[c] = queue_count[c];
      chan_drained[c] = (queue_count[c] == '0) && (live_count[c] == '0) && !delivering[c];
    end
  end

  // COUNTERS
  logic [WT_DMA_COUNT_W-1:0] timeouts_now_q;
  logic dropped_q;
  logic poisoned_q;
  logic [WT_DMA_COUNT_W-1:0] live_total_q;
  logic [WT_DMA_COUNT_W-1:0] quar_total_q;
  logic [CounterW-1:0] cpl_dropped_q;
  logic [CounterW-1:0] timeouts_q;
  logic [CounterW-1:0] poisoned_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeouts_now_q   <= '0;
      dropped_q        <= 1'b0;
      poisoned_q       <= 1'b0;
      live_total_q     <= '0;
      quar_total_q     <= '0;
      cpl_dropped_q    <= '0;
      timeouts_q       <= '0;
      poisoned_count_q <= '0;
    end else begin
      timeouts_now_q   <= WT_DMA_COUNT_W'($countones(timeout_fire));
      dropped_q        <= dropped;
      poisoned_q       <= poisoned;
      live_total_q     <= WT_DMA_COUNT_W'(count_state(entry, WT_TAG_LIVE));
      quar_total_q     <= WT_DMA_COUNT_W'(count_state(entry, WT_TAG_QUAR));
      cpl_dropped_q    <= cpl_dropped_q + CounterW'(dropped_q);
      timeouts_q       <= timeouts_q + CounterW'(timeouts_now_q);
      poisoned_count_q <= poisoned_count_q + CounterW'(poisoned_q);
    end
  end

  function automatic int unsigned count_state(input wt_dma_tag_t [WT_DMA_TAGS-1:0] e,
                                              input wt_dma_tag_state_e state);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      n = n + ((e[i].state == state) ? 1 : 0);
    end
    return n;
  endfunction

  always_comb begin
    stat.live        = live_total_q;
    stat.quarantined = quar_total_q;
    stat.cpl_dropped = cpl_dropped_q;
    stat.timeouts    = timeouts_q;
    stat.poisoned    = poisoned_count_q;
  end

  // ASSERTIONS
  for (genvar c = 0; c < WT_DMA_CHANS; c++) begin : g_assert_chan
    a_drained_empty :
    assert property (@(posedge clk) disable iff (!rst_n) chan_drained[c] |-> chan_tags[c] == '0)
    else $error("wt_dma_engine: channel %0d drained with tags held", c);

    a_no_grant_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) chan_stop[c] |-> !rd_grant[c] && !wr_grant[c])
    else $error("wt_dma_engine: grant to stopped channel %0d", c);

    a_no_data_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data.valid && (rd_data.chan == WT_DMA_CHAN_W'(c)) |-> !chan_stop[c] && !err_mask_q[c])
    else $error("wt_dma_engine: data delivered to stopped or failed channel %0d", c);
  end

  a_ram_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we[0] |-> entry[ram_waddr[0][WT_DMA_RAM_ADDR_W-1-:WT_DMA_TAG_W]].held)
  else $error("wt_dma_engine: reorder buffer write into a slot that is not held");

  a_ram_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_re |-> !busy[ram_raddr[WT_DMA_RAM_ADDR_W-1-:WT_DMA_TAG_W]])
  else $error("wt_dma_engine: reorder buffer slot read while its data is written");

  a_rc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rc_ready |=> rc_ready)
  else $error("wt_dma_engine: completions back-pressured out of reset");

endmodule
