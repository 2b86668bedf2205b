// Tag table of the DMA engine with its timers, free index and live counts.
module wt_dma_eng_tags
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 tick,
    input logic          [15:0] timeout_ticks,
    input wt_dma_timer_t        quarantine_ticks,
    input wt_dma_timer_t        malformed_ticks,

    // requester
    input  wt_dma_issue_t issue,
    output logic          free_any,
    output wt_dma_index_t free_index,
    output wt_dma_gen_t   free_gen,    // generation of the next issue of free_index

    // completion stage 2 and drain
    input wt_dma_tag_upd_t                   upd,
    input logic            [WT_DMA_TAGS-1:0] defer,
    input logic            [WT_DMA_TAGS-1:0] release_mask,

    output wt_dma_tag_t   [ WT_DMA_TAGS-1:0] entry,
    output logic          [ WT_DMA_TAGS-1:0] timeout_fire,
    output logic          [WT_DMA_CHANS-1:0] chan_timeout,
    output wt_dma_count_t [WT_DMA_CHANS-1:0] live_count
);

  wt_dma_tag_t [WT_DMA_TAGS-1:0] entry_q;
  wt_dma_tag_t [WT_DMA_TAGS-1:0] entry_d;
  wt_dma_count_t [WT_DMA_CHANS-1:0] live_q;
  wt_dma_count_t [WT_DMA_CHANS-1:0] live_d;
  logic [WT_DMA_TAGS-1:0] free_vec;

  // TIMEOUT
  // An expired timer holds at zero while either completion stage holds the index.
  always_comb begin
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      timeout_fire[i] = (entry_q[i].state == WT_TAG_LIVE) && (entry_q[i].timer == '0) && !defer[i];
    end
  end

  always_comb begin
    chan_timeout = '0;
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      if (timeout_fire[i]) begin
        chan_timeout[entry_q[i].owner] = 1'b1;
      end
    end
  end

  // ENTRY UPDATE
  // The writers touch disjoint entries or fields: issue takes free entries, stage 2 and the
  // timeout live ones, the quarantine tick and the drain entries that are not live.
  always_comb begin
    entry_d = entry_q;
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      if (tick) begin
        if ((entry_q[i].state == WT_TAG_LIVE) && (entry_q[i].timer != '0)) begin
          entry_d[i].timer = entry_q[i].timer - 1'b1;
        end else if (entry_q[i].state == WT_TAG_QUAR) begin
          if (entry_q[i].timer <= WT_DMA_TIMER_W'(1)) begin
            entry_d[i].state = WT_TAG_FREE;
            entry_d[i].timer = '0;
          end else begin
            entry_d[i].timer = entry_q[i].timer - 1'b1;
          end
        end
      end

      if (timeout_fire[i]) begin
        entry_d[i].state = WT_TAG_QUAR;
        entry_d[i].err   = 1'b1;
        entry_d[i].timer = quarantine_ticks;
      end

      if (upd.valid && (upd.index == WT_DMA_TAG_W'(i))) begin
        entry_d[i].state  = upd.state;
        entry_d[i].remain = upd.remain;
        entry_d[i].next   = upd.next;
        entry_d[i].err    = upd.err;
        if (upd.state == WT_TAG_QUAR) begin
          entry_d[i].timer = malformed_ticks;
        end
      end

      if (release_mask[i]) begin
        entry_d[i].held = 1'b0;
      end

      if (issue.valid && (issue.index == WT_DMA_TAG_W'(i))) begin
        entry_d[i].state  = WT_TAG_LIVE;
        entry_d[i].held   = 1'b1;
        entry_d[i].gen    = entry_q[i].gen + 1'b1;
        entry_d[i].owner  = issue.chan;
        entry_d[i].remain = issue.bytes;
        entry_d[i].next   = issue.offset;
        entry_d[i].err    = 1'b0;
        entry_d[i].timer  = WT_DMA_TIMER_W'(timeout_ticks);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  assign entry = entry_q;

  // FREE INDEX
  always_comb begin
    free_index = '0;
    for (int i = WT_DMA_TAGS - 1; i >= 0; i--) begin
      free_vec[i] = (entry_q[i].state == WT_TAG_FREE) && !entry_q[i].held;
      if (free_vec[i]) begin
        free_index = WT_DMA_TAG_W'(i);
      end
    end
  end

  // The flag is registered from the next table, so the requester's pick starts at a register.
  logic free_any_q;
  logic free_any_d;

  always_comb begin
    free_any_d = 1'b0;
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      free_any_d = free_any_d || ((entry_d[i].state == WT_TAG_FREE) && !entry_d[i].held);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_any_q <= 1'b1;  // every entry free out of reset
    end else begin
      free_any_q <= free_any_d;
    end
  end

  assign free_any = free_any_q;
  assign free_gen = entry_q[free_index].gen + 1'b1;

  // LIVE COUNTS
  // One sum per channel: the issue, the stage 2 retire and every timeout of the cycle.
  always_comb begin
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      live_d[c] = live_q[c];
      if (issue.valid && (issue.chan == WT_DMA_CHAN_W'(c))) begin
        live_d[c] = live_d[c] + 1'b1;
      end
      if (upd.valid && (upd.state != WT_TAG_LIVE) && (upd.owner == WT_DMA_CHAN_W'(c))) begin
        live_d[c] = live_d[c] - 1'b1;
      end
      for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
        if (timeout_fire[i] && (entry_q[i].owner == WT_DMA_CHAN_W'(c))) begin
          live_d[c] = live_d[c] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  assign live_count = live_q;

  // ASSERTIONS
  function automatic logic [WT_DMA_TAGS-1:0] entry_held(input wt_dma_tag_t [WT_DMA_TAGS-1:0] e);
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      entry_held[i] = e[i].held;
    end
  endfunction

  function automatic logic [WT_DMA_TAGS-1:0] entry_live(input wt_dma_tag_t [WT_DMA_TAGS-1:0] e);
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      entry_live[i] = e[i].state == WT_TAG_LIVE;
    end
  endfunction

  function automatic wt_dma_count_t live_of(input wt_dma_tag_t [WT_DMA_TAGS-1:0] e, input int c);
    wt_dma_count_t n;
    n = '0;
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      if ((e[i].state == WT_TAG_LIVE) && (e[i].owner == WT_DMA_CHAN_W'(c))) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  for (genvar c = 0; c < WT_DMA_CHANS; c++) begin : g_assert_chan
    a_live_count :
    assert property (@(posedge clk) disable iff (!rst_n) live_q[c] == live_of(entry_q, c))
    else $error("wt_dma_eng_tags: live count of channel %0d differs from its live tags", c);
  end

  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid |-> (entry_q[issue.index].state == WT_TAG_FREE) && !entry_q[issue.index].held)
  else $error("wt_dma_eng_tags: issue of an index that is not free");

  a_issue_any :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> free_any)
  else $error("wt_dma_eng_tags: issue without a free index");

  a_free_any :
  assert property (@(posedge clk) disable iff (!rst_n) free_any == (|free_vec))
  else $error("wt_dma_eng_tags: free flag differs from the table");

  a_upd_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd.valid |-> (entry_q[upd.index].state == WT_TAG_LIVE) && entry_q[upd.index].held)
  else $error("wt_dma_eng_tags: stage 2 write of an entry that is not live");

  a_upd_owner :
  assert property (@(posedge clk) disable iff (!rst_n) upd.valid |-> entry_q[upd.index].owner == upd.owner)
  else $error("wt_dma_eng_tags: stage 2 write for another owner");

  a_upd_not_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) upd.valid |-> !timeout_fire[upd.index])
  else $error("wt_dma_eng_tags: timeout and completion retire one index in one cycle");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_mask != '0 |-> (release_mask & ~entry_held(
      entry_q
  )) == '0)
  else $error("wt_dma_eng_tags: release of an index that is not held");

  a_release_not_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_mask != '0 |-> (release_mask & entry_live(
      entry_q
  )) == '0)
  else $error("wt_dma_eng_tags: release of a live index");

  a_live_held :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_live(
      entry_q
  ) & ~entry_held(
      entry_q
  )) == '0)
  else $error("wt_dma_eng_tags: live index not held by its channel");

endmodule
