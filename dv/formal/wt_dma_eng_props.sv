// Tag protocol properties of the DMA engine: retire, reissue, slot ownership and drain order.
`ifdef WT_FORMAL_TAPS
`define WT_DMA_ENG_PEEK
`endif
`ifdef WT_FORMAL
`define WT_DMA_ENG_PEEK
`endif

`ifdef WT_DMA_ENG_PEEK
// Registers of the completion pipeline and the drain that the induction lemmas relate to the
// ghost state
typedef struct packed {
  wt_dma_eng_pkg::wt_dma_index_t [wt_pkg::WT_DMA_TAGS-1:0] link;
  wt_dma_eng_pkg::wt_dma_index_t [wt_pkg::WT_DMA_CHANS-1:0] head;
  wt_dma_eng_pkg::wt_dma_index_t [wt_pkg::WT_DMA_CHANS-1:0] tail;
  wt_dma_eng_pkg::wt_dma_count_t [wt_pkg::WT_DMA_CHANS-1:0] count;
  logic reader;
  wt_pkg::wt_dma_chan_t reader_chan;
  wt_dma_eng_pkg::wt_dma_index_t reader_index;
  logic read_valid;
  wt_pkg::wt_dma_chan_t read_chan;
  logic out_valid;
  wt_pkg::wt_dma_chan_t out_chan;
  logic s1_valid;
  logic s1_sop;
  logic s1_eop;
  logic [7:0] s1_tag;
  logic s2_valid;
  logic s2_sop;
  logic s2_eop;
  logic [7:0] s2_tag;
  logic snap_hit;
  wt_pkg::wt_dma_chan_t snap_owner;
  wt_dma_eng_pkg::wt_dma_bytes_t snap_remain;
  wt_dma_eng_pkg::wt_dma_offset_t snap_next;
  logic snap_err;
  logic ctx_write;
  wt_dma_eng_pkg::wt_dma_index_t ctx_index;
  logic in_part;
} wt_dma_eng_peek_t;
`endif

`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the tag table, the completion pipeline and the drain, whose own implications the
// proof front end cannot take. Payload data steers no tag, slot or queue, so it is tied to zero.
module wt_dma_eng_taps
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                tick,
    input  logic             [            15:0] timeout_ticks,
    input  wt_dma_timer_t                       quarantine_ticks,
    input  wt_dma_timer_t                       malformed_ticks,
    input  wt_dma_issue_t                       issue,
    input  wt_cpl_beat_t                        rc,
    input  logic             [WT_DMA_CHANS-1:0] discard,
    input  logic             [WT_DMA_CHANS-1:0] discard_now,
    output logic                                rc_ready,
    output logic                                free_any,
    output wt_dma_index_t                       free_index,
    output wt_dma_tag_upd_t                     upd,
    output logic             [ WT_DMA_TAGS-1:0] timeout_fire,
    output logic             [ WT_DMA_TAGS-1:0] release_mask,
    output logic             [WT_DMA_LANES-1:0] ram_we,
    output wt_dma_ram_addr_t [WT_DMA_LANES-1:0] ram_waddr,
    output logic                                ram_re,
    output wt_dma_ram_addr_t                    ram_raddr,
    output wt_dma_rd_data_t                     rd_data,
    output wt_dma_tag_t      [ WT_DMA_TAGS-1:0] entry,
    output wt_dma_eng_peek_t                    peek
);

  wt_cpl_beat_t rc_in;
  logic [WT_DMA_TAGS-1:0] defer;
  logic [WT_DMA_TAGS-1:0] busy;

  always_comb begin
    rc_in = rc;
    rc_in.data = '0;
  end

  wt_dma_eng_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .timeout_ticks(timeout_ticks),
      .quarantine_ticks(quarantine_ticks),
      .malformed_ticks(malformed_ticks),
      .issue(issue),
      .free_any(free_any),
      .free_index(free_index),
      .free_gen(),
      .upd(upd),
      .defer(defer),
      .release_mask(release_mask),
      .entry(entry),
      .timeout_fire(timeout_fire),
      .chan_timeout(),
      .live_count()
  );

  wt_dma_eng_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .rc(rc_in),
      .rc_ready(rc_ready),
      .entry(entry),
      .upd(upd),
      .defer(defer),
      .busy(busy),
      .err_valid(),
      .err_chan(),
      .err_cause(),
      .dropped(),
      .poisoned(),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata()
  );

  // INTERNAL STATE FOR THE LEMMAS
  always_comb begin
    peek.link = u_drain.link_q;
    peek.head = u_drain.head_q;
    peek.tail = u_drain.tail_q;
    peek.count = u_drain.count_q;
    peek.reader = u_drain.reader_q;
    peek.reader_chan = u_drain.reader_chan_q;
    peek.reader_index = u_drain.reader_index_q;
    peek.read_valid = u_drain.read_q.valid;
    peek.read_chan = u_drain.read_q.chan;
    peek.out_valid = u_drain.out_q.valid;
    peek.out_chan = u_drain.out_q.chan;
    peek.s1_valid = u_cpl.s1_valid_q;
    peek.s1_sop = u_cpl.s1_data_q.sop;
    peek.s1_eop = u_cpl.s1_data_q.eop;
    peek.s1_tag = u_cpl.s1_data_q.hdr.tag;
    peek.s2_valid = u_cpl.s2_valid_q;
    peek.s2_sop = u_cpl.s2_data_q.sop;
    peek.s2_eop = u_cpl.s2_data_q.eop;
    peek.s2_tag = u_cpl.s2_data_q.hdr.tag;
    peek.snap_hit = u_cpl.s2_snap_q.hit;
    peek.snap_owner = u_cpl.s2_snap_q.owner;
    peek.snap_remain = u_cpl.s2_snap_q.remain;
    peek.snap_next = u_cpl.s2_snap_q.next;
    peek.snap_err = u_cpl.s2_snap_q.err;
    peek.ctx_write = u_cpl.ctx_write_q;
    peek.ctx_index = u_cpl.ctx_index_q;
    peek.in_part = u_cpl.in_part_q;
  end

  wt_dma_eng_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .entry(entry),
      .busy(busy),
      .discard(discard),
      .discard_now(discard_now),
      .release_mask(release_mask),
      .queue_count(),
      .delivering(),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata('0),
      .rd_data(rd_data)
  );

endmodule

`else

// Ghost state per index follows each issue from the requester's side: its generation, channel,
// timeout and quarantine by the specification's tick rules, whether it is outstanding, held by
// its channel's drain queue, retired whole and read. The completion stream is followed through
// its two pipeline stages, so every slot write can be traced to the completion head that
// matched a live tag. A queue per channel keeps its issue order.
module wt_dma_eng_props
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                tick,
    input logic             [            15:0] timeout_ticks,
    input wt_dma_timer_t                       quarantine_ticks,
    input wt_dma_timer_t                       malformed_ticks,
    input wt_dma_issue_t                       issue,
    input wt_cpl_beat_t                        rc,
    input logic                                rc_ready,
    input wt_dma_tag_upd_t                     upd,
    input logic             [ WT_DMA_TAGS-1:0] timeout_fire,
    input logic             [ WT_DMA_TAGS-1:0] release_mask,
    input logic             [WT_DMA_LANES-1:0] ram_we,
    input wt_dma_ram_addr_t [WT_DMA_LANES-1:0] ram_waddr,
    input logic                                ram_re,
    input wt_dma_ram_addr_t                    ram_raddr,
    input wt_dma_rd_data_t                     rd_data,
    input logic             [WT_DMA_CHANS-1:0] discard
);

  localparam int unsigned QueueW = $clog2(WT_DMA_TAGS + 1);

  function automatic wt_dma_index_t slot_of(input wt_dma_ram_addr_t addr);
    return addr[WT_DMA_RAM_ADDR_W-1-:WT_DMA_TAG_W];
  endfunction

  // INDEX GHOSTS
  wt_dma_gen_t [WT_DMA_TAGS-1:0] g_gen;
  wt_dma_chan_t [WT_DMA_TAGS-1:0] g_chan;
  logic [WT_DMA_TAGS-1:0] g_out;  // issued, not retired
  logic [WT_DMA_TAGS-1:0] g_held;  // issued, not released by the drain
  logic [WT_DMA_TAGS-1:0] g_quar;
  logic [WT_DMA_TAGS-1:0] g_whole;  // retired by its last completion without error
  logic [WT_DMA_TAGS-1:0] g_read;  // slot read by the drain since the issue
  logic [WT_DMA_TAGS-1:0][15:0] g_time_left;
  wt_dma_timer_t [WT_DMA_TAGS-1:0] g_quar_left;

  logic [WT_DMA_TAGS-1:0] retire_cpl;
  logic [WT_DMA_TAGS-1:0] retire_bad;  // malformed, into quarantine
  logic [WT_DMA_TAGS-1:0] issue_hit;
  wt_dma_index_t read_slot;

  assign read_slot = slot_of(ram_raddr);

  for (genvar i = 0; i < WT_DMA_TAGS; i++) begin : g_index
    assign issue_hit[i] = issue.valid && (issue.index == WT_DMA_TAG_W'(i));
    assign retire_cpl[i] = upd.valid && (upd.index == WT_DMA_TAG_W'(i)) &&
        (upd.state != WT_TAG_LIVE);
    assign retire_bad[i] = retire_cpl[i] && (upd.state == WT_TAG_QUAR);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        g_gen[i] <= '0;
        g_chan[i] <= '0;
        g_out[i] <= 1'b0;
        g_held[i] <= 1'b0;
        g_quar[i] <= 1'b0;
        g_whole[i] <= 1'b0;
        g_read[i] <= 1'b0;
        g_time_left[i] <= '0;
        g_quar_left[i] <= '0;
      end else if (issue_hit[i]) begin
        g_gen[i] <= g_gen[i] + 1'b1;
        g_chan[i] <= issue.chan;
        g_out[i] <= 1'b1;
        g_held[i] <= 1'b1;
        g_whole[i] <= 1'b0;
        g_read[i] <= 1'b0;
        g_time_left[i] <= timeout_ticks;
      end else begin
        if (retire_cpl[i] || timeout_fire[i]) begin
          g_out[i]   <= 1'b0;
          g_whole[i] <= retire_cpl[i] && (upd.state == WT_TAG_FREE) && !upd.err;
        end
        if (release_mask[i]) begin
          g_held[i] <= 1'b0;
        end
        if (ram_re && (read_slot == WT_DMA_TAG_W'(i))) begin
          g_read[i] <= 1'b1;
        end
        if (tick && (g_time_left[i] != '0)) begin
          g_time_left[i] <= g_time_left[i] - 1'b1;
        end

        // Quarantine ends at the Q-th tick after the retire, or the first tick when Q is 0
        if (timeout_fire[i]) begin
          g_quar[i] <= 1'b1;
          g_quar_left[i] <= quarantine_ticks;
        end else if (retire_bad[i]) begin
          g_quar[i] <= 1'b1;
          g_quar_left[i] <= malformed_ticks;
        end else if (tick && g_quar[i]) begin
          g_quar[i] <= g_quar_left[i] > WT_DMA_TIMER_W'(1);
          g_quar_left[i] <= (g_quar_left[i] > WT_DMA_TIMER_W'(1)) ? g_quar_left[i] - 1'b1 : '0;
        end
      end
    end
  end

  // COMPLETION STREAM
  // Stage 1 and stage 2 copies of the accepted beats, and the head that each data beat follows.
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic [7:0] tag;
  } beat_t;

  beat_t s1;
  beat_t s2;
  wt_dma_index_t s1_slot;
  wt_dma_index_t s2_slot;
  logic s2_head;
  logic s2_match;
  logic ctx_valid;
  wt_dma_index_t ctx_slot;
  wt_dma_chan_t ctx_chan;
  logic ctx_fresh;  // slot not issued again since the head
  logic cur_valid;
  wt_dma_index_t cur_slot;
  wt_dma_chan_t cur_chan;
  logic cur_fresh;
  logic [WT_DMA_TAGS-1:0] defer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
      s2 <= '0;
    end else begin
      s1.valid <= rc.valid && rc_ready;
      s1.sop <= rc.sop;
      s1.eop <= rc.eop;
      s1.tag <= rc.hdr.tag;
      s2 <= s1;
    end
  end

  assign s1_slot = s1.tag[WT_DMA_TAG_W-1:0];
  assign s2_slot = s2.tag[WT_DMA_TAG_W-1:0];
  assign s2_head = s2.valid && s2.sop;
  assign s2_match = s2_head && g_out[s2_slot] &&
      (g_gen[s2_slot] == s2.tag[WT_DMA_TAG_W+:WT_DMA_GEN_W]);

  always_comb begin
    if (s2.sop) begin
      cur_valid = s2_match;
      cur_slot  = s2_slot;
      cur_chan  = g_chan[s2_slot];
      cur_fresh = 1'b1;
    end else begin
      cur_valid = s2.valid && ctx_valid;
      cur_slot  = ctx_slot;
      cur_chan  = ctx_chan;
      cur_fresh = ctx_fresh;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      ctx_slot  <= '0;
      ctx_chan  <= '0;
      ctx_fresh <= 1'b0;
    end else begin
      if (s2.valid) begin
        ctx_valid <= cur_valid && !s2.eop;
        ctx_slot  <= cur_slot;
        ctx_chan  <= cur_chan;
      end
      ctx_fresh <= (s2.valid ? cur_fresh : ctx_fresh) &&
          !(issue.valid && (issue.index == (s2.valid ? cur_slot : ctx_slot)));
    end
  end

  // A completion head in either stage holds off the timeout of its index
  always_comb begin
    defer = '0;
    if (s1.valid && s1.sop) begin
      defer[s1_slot] = 1'b1;
    end
    if (s2_head) begin
      defer[s2_slot] = 1'b1;
    end
  end

  // SLOT WRITES AND READS
  logic [WT_DMA_LANES-1:0] write_owned;
  logic [WT_DMA_LANES-1:0] write_on_read;

  for (genvar l = 0; l < WT_DMA_LANES; l++) begin : g_lane
    assign write_owned[l] = cur_valid && cur_fresh && (slot_of(
        ram_waddr[l]
    ) == cur_slot) && g_held[cur_slot] && (g_chan[cur_slot] == cur_chan);
    assign write_on_read[l] = ram_re && ram_we[l] && (slot_of(ram_waddr[l]) == read_slot);
  end

  // Reads on their way to rd_data, with the channel of the slot at the read
  logic [1:0] read_valid;
  wt_dma_chan_t [1:0] read_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= '0;
      read_chan  <= '0;
    end else begin
      read_valid <= {read_valid[0], ram_re};
      read_chan  <= {read_chan[0], g_chan[read_slot]};
    end
  end

  // ISSUE ORDER
  wt_dma_index_t [WT_DMA_CHANS-1:0][WT_DMA_TAGS-1:0] order;  // held slots, oldest first
  logic [WT_DMA_CHANS-1:0][QueueW-1:0] order_count;
  logic [WT_DMA_CHANS-1:0][WT_DMA_TAGS-1:0] chan_slots;  // held slots of the channel
  logic [WT_DMA_CHANS-1:0][WT_DMA_TAGS-1:0] chan_head;
  logic [WT_DMA_CHANS-1:0][WT_DMA_TAGS-1:0] release_bad;  // released out of order or unread
  logic [WT_DMA_CHANS-1:0] read_out_of_order;

  for (genvar c = 0; c < WT_DMA_CHANS; c++) begin : g_order
    logic push;
    logic pop;

    assign push = issue.valid && (issue.chan == WT_DMA_CHAN_W'(c));
    assign pop  = (order_count[c] != '0) && release_mask[order[c][0]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order[c] <= '0;
        order_count[c] <= '0;
      end else begin
        if (pop) begin
          order[c] <= order[c] >> WT_DMA_TAG_W;
        end
        if (push) begin
          order[c][QueueW'(order_count[c]-QueueW'(pop))] <= issue.index;
        end
        order_count[c] <= order_count[c] + QueueW'(push) - QueueW'(pop);
      end
    end

    always_comb begin
      chan_head[c] = '0;
      if (order_count[c] != '0) begin
        chan_head[c][order[c][0]] = 1'b1;
      end
      for (int i = 0; i < WT_DMA_TAGS; i++) begin
        chan_slots[c][i] = g_held[i] && (g_chan[i] == WT_DMA_CHAN_W'(c));
        release_bad[c][i] = release_mask[i] && chan_slots[c][i] && (!chan_head[c][i] ||
            (g_whole[i] && !discard[c] && !g_read[i] &&
            !(ram_re && (read_slot == WT_DMA_TAG_W'(i)))));
      end
    end

    assign read_out_of_order[c] = ram_re && chan_slots[c][read_slot] && !chan_head[c][read_slot];
  end

  // ASSERTIONS
  // Each property is one expression under its clock, so the proof and the simulator
  // read the same text.
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue.valid || (!g_out[issue.index] && !g_held[issue.index] && !g_quar[issue.index]))
  else $error("wt_dma_eng_props: index issued while outstanding, held or quarantined");

  a_retire_issued :
  assert property (@(posedge clk) disable iff (!rst_n) ((retire_cpl | timeout_fire) & ~g_out) == '0)
  else $error("wt_dma_eng_props: retire of a tag that is not outstanding");

  a_retire_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_cpl & timeout_fire) == '0)
  else $error("wt_dma_eng_props: completion and timeout retire one tag together");

  a_update_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      !upd.valid || (s2_match && (upd.index == s2_slot) && (upd.owner == g_chan[s2_slot])))
  else $error("wt_dma_eng_props: tag entry changed by a completion of another tag");

  a_timeout_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_out & ~defer & ~timeout_fire & ~retire_cpl & expired(
      g_time_left
  )) == '0)
  else $error("wt_dma_eng_props: outstanding tag past its timeout not retired");

  a_timeout_early :
  assert property (@(posedge clk) disable iff (!rst_n) (timeout_fire & ~expired(g_time_left)) == '0)
  else $error("wt_dma_eng_props: tag timed out before its timeout");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_we & ~write_owned) == '0)
  else $error("wt_dma_eng_props: completion data written outside a slot its channel holds");

  a_read_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ram_re || (g_held[read_slot] && g_whole[read_slot]))
  else $error("wt_dma_eng_props: drain read of a slot whose read is not complete and clean");

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) write_on_read == '0)
  else $error("wt_dma_eng_props: slot read while completion data is written into it");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & (~g_held | g_out)) == '0)
  else $error("wt_dma_eng_props: release of a slot that is not held or still outstanding");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_out_of_order == '0)
  else $error("wt_dma_eng_props: slot read out of its channel's issue order");

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) release_bad == '0)
  else $error("wt_dma_eng_props: slot released out of issue order or without delivery");

  a_deliver_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_data.valid || (read_valid[1] && (rd_data.chan == read_chan[1]) && !discard[rd_data.chan]))
  else $error("wt_dma_eng_props: data delivered to another channel or a discarding one");

  function automatic logic [WT_DMA_TAGS-1:0] expired(input logic [WT_DMA_TAGS-1:0][15:0] left);
    for (int i = 0; i < WT_DMA_TAGS; i++) begin
      expired[i] = left[i] == '0;
    end
  endfunction

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
module wt_dma_eng_formal
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             tick,
    input logic          [            15:0] timeout_ticks,
    input wt_dma_timer_t                    quarantine_ticks,
    input wt_dma_timer_t                    malformed_ticks,
    input wt_dma_issue_t                    issue,
    input wt_cpl_beat_t                     rc,
    input logic          [WT_DMA_CHANS-1:0] discard,
    input logic          [WT_DMA_CHANS-1:0] discard_now
);

  logic rc_ready;
  logic free_any;
  wt_dma_index_t free_index;
  wt_dma_tag_upd_t upd;
  logic [WT_DMA_TAGS-1:0] timeout_fire;
  logic [WT_DMA_TAGS-1:0] release_mask;
  logic [WT_DMA_LANES-1:0] ram_we;
  wt_dma_ram_addr_t [WT_DMA_LANES-1:0] ram_waddr;
  logic ram_re;
  wt_dma_ram_addr_t ram_raddr;
  wt_dma_rd_data_t rd_data;
  wt_dma_tag_t [WT_DMA_TAGS-1:0] entry;
  wt_dma_eng_peek_t peek;

  wt_dma_eng_taps u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .timeout_ticks(timeout_ticks),
      .quarantine_ticks(quarantine_ticks),
      .malformed_ticks(malformed_ticks),
      .issue(issue),
      .rc(rc),
      .discard(discard),
      .discard_now(discard_now),
      .rc_ready(rc_ready),
      .free_any(free_any),
      .free_index(free_index),
      .upd(upd),
      .timeout_fire(timeout_fire),
      .release_mask(release_mask),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .rd_data(rd_data),
      .entry(entry),
      .peek(peek)
  );

  wt_dma_eng_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .tick(tick),
      .timeout_ticks(timeout_ticks),
      .quarantine_ticks(quarantine_ticks),
      .malformed_ticks(malformed_ticks),
      .issue(issue),
      .rc(rc),
      .rc_ready(rc_ready),
      .upd(upd),
      .timeout_fire(timeout_fire),
      .release_mask(release_mask),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_re(ram_re),
      .ram_raddr(ram_raddr),
      .rd_data(rd_data),
      .discard(discard)
  );

  // ENVIRONMENT
  // Every run starts in reset and stays out of it after. The requester issues the free index
  // that the tag table offers, a read of 1 to 512 bytes inside its slot. Completions keep their
  // framing, and every header field, status, tick and timer setting is free. The discard of
  // this cycle includes the registered one, as in the engine.
  logic started = 1'b0;
  logic in_part;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_part <= 1'b0;
    end else if (rc.valid && rc_ready) begin
      in_part <= !rc.eop;
    end
  end

  always_comb begin
    assume (rst_n == started);
    if (issue.valid) begin
      assume (free_any && (issue.index == free_index));
      assume (issue.bytes != '0);
      assume (32'(issue.offset) + 32'(issue.bytes) <= WT_DMA_SLOT_BYTES);
      assume (issue.last == wt_dma_offset_t'(issue.offset + issue.bytes - 1'b1));
    end
    if (rc.valid && rc_ready) begin
      assume (rc.sop == !in_part);
    end
    assume ((discard & ~discard_now) == '0);
  end

  // LEMMAS
  // The ghost state equals the tag table, each channel's ghost queue is the drain's list, and the
  // two completion stages and the data context agree with the ghost copies. Proved with the
  // properties, they make the induction close.
  logic s2_open;  // a completion has passed stage 2 without its last beat
  logic s2_after;
  logic s1_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_open <= 1'b0;
    end else if (u_props.s2.valid) begin
      s2_open <= !u_props.s2.eop;
    end
  end

  assign s2_after = u_props.s2.valid ? !u_props.s2.eop : s2_open;
  assign s1_after = u_props.s1.valid ? !u_props.s1.eop : s2_after;

  always_comb begin
    if (rst_n) begin
      assert (peek.in_part == in_part);
      assert (in_part == s1_after);
      assert (!u_props.s2.valid || (u_props.s2.sop == !s2_open));
      assert (!u_props.s1.valid || (u_props.s1.sop == !s2_after));
      assert (peek.s1_valid == u_props.s1.valid);
      assert (!u_props.s1.valid || ((peek.s1_sop == u_props.s1.sop) &&
          (peek.s1_eop == u_props.s1.eop) && (peek.s1_tag == u_props.s1.tag)));
      assert (peek.s2_valid == u_props.s2.valid);
      assert (!u_props.s2.valid || ((peek.s2_sop == u_props.s2.sop) &&
          (peek.s2_eop == u_props.s2.eop) && (peek.s2_tag == u_props.s2.tag)));
      assert (!(u_props.s2_head && peek.snap_hit) || (u_props.s2_match &&
          (peek.snap_owner == entry[u_props.s2_slot].owner) &&
          (peek.snap_remain == entry[u_props.s2_slot].remain) &&
          (peek.snap_next == entry[u_props.s2_slot].next) &&
          (peek.snap_err == entry[u_props.s2_slot].err)));
      assert (!peek.ctx_write || (u_props.ctx_valid && s2_open &&
          (peek.ctx_index == u_props.ctx_slot) && u_props.ctx_fresh &&
          u_props.g_held[u_props.ctx_slot] &&
          (u_props.g_chan[u_props.ctx_slot] == u_props.ctx_chan)));
      assert (!u_props.ctx_valid || s2_open);
      for (int i = 0; i < WT_DMA_TAGS; i++) begin
        assert (u_props.g_out[i] == (entry[i].state == WT_TAG_LIVE));
        assert (u_props.g_quar[i] == (entry[i].state == WT_TAG_QUAR));
        assert ((entry[i].state == WT_TAG_FREE) == !(u_props.g_out[i] || u_props.g_quar[i]));
        assert (u_props.g_held[i] == entry[i].held);
        assert (u_props.g_gen[i] == entry[i].gen);
        assert (u_props.g_chan[i] == entry[i].owner);
        assert (!u_props.g_out[i] || u_props.g_held[i]);
        assert (!u_props.g_out[i] || (entry[i].timer == WT_DMA_TIMER_W'(u_props.g_time_left[i])));
        assert (!u_props.g_quar[i] || ((entry[i].timer == u_props.g_quar_left[i]) && entry[i].err));
        assert (!u_props.g_whole[i] || ((entry[i].state == WT_TAG_FREE) && !entry[i].err));
        assert (!(entry[i].held && (entry[i].state == WT_TAG_FREE)) ||
            (u_props.g_whole[i] == !entry[i].err));
      end
      for (int c = 0; c < WT_DMA_CHANS; c++) begin
        assert (32'(peek.count[c]) == 32'(u_props.order_count[c]));
        assert (32'(peek.count[c]) == $countones(u_props.chan_slots[c]));
        assert ((peek.count[c] == '0) || (peek.head[c] == u_props.order[c][0]));
        assert ((peek.count[c] == '0) ||
            (peek.tail[c] == u_props.order[c][WT_DMA_TAG_W'(peek.count[c]-1'b1)]));
        for (int k = 0; k < WT_DMA_TAGS; k++) begin
          assert (k >= 32'(peek.count[c]) || u_props.chan_slots[c][u_props.order[c][k]]);
          assert (k + 1 >= 32'(peek.count[c]) ||
                  (peek.link[u_props.order[c][k]] == u_props.order[c][(k+1)%WT_DMA_TAGS]));
        end
        for (int i = 0; i < WT_DMA_TAGS; i++) begin
          assert (!u_props.chan_slots[c][i] || in_order(u_props.order[c], peek.count[c], i));
        end
      end
      assert (!peek.reader || ((peek.count[peek.reader_chan] != '0) &&
          (peek.reader_index == peek.head[peek.reader_chan]) &&
          u_props.g_whole[peek.reader_index] &&
          !(peek.ctx_write && (peek.ctx_index == peek.reader_index))));
      assert (peek.read_valid == u_props.read_valid[0]);
      assert (!peek.read_valid || (peek.read_chan == u_props.read_chan[0]));
      assert (!peek.out_valid || (u_props.read_valid[1] && (peek.out_chan == u_props.read_chan[1])));
    end
  end

  function automatic logic in_order(input wt_dma_index_t [WT_DMA_TAGS-1:0] list,
                                    input wt_dma_count_t count, input int index);
    in_order = 1'b0;
    for (int k = 0; k < WT_DMA_TAGS; k++) begin
      if ((k < 32'(count)) && (list[k] == WT_DMA_TAG_W'(index))) begin
        in_order = 1'b1;
      end
    end
  endfunction

  // REACHABILITY
  always_comb begin
    cover (rst_n && ram_re && rd_data.valid);
    cover (rst_n && (u_props.retire_bad != '0));
    cover (rst_n && (timeout_fire != '0) && (release_mask != '0));
    cover (rst_n && issue.valid && (u_props.g_gen[issue.index] == 3'd2));
    cover (rst_n && (peek.count[0] == 3'd3) && (peek.count[1] == '0));
    cover (rst_n && (ram_we != '0) && !u_props.s2.sop);
  end

endmodule

`else

// SIMULATION BINDING
bind wt_dma_engine wt_dma_eng_props u_props (
    .clk(clk),
    .rst_n(rst_n),
    .tick(tick),
    .timeout_ticks(timeout_q),
    .quarantine_ticks(quarantine_ticks_q),
    .malformed_ticks(malformed_ticks_q),
    .issue(issue),
    .rc(rc),
    .rc_ready(rc_ready),
    .upd(upd),
    .timeout_fire(timeout_fire),
    .release_mask(release_mask),
    .ram_we(ram_we),
    .ram_waddr(ram_waddr),
    .ram_re(ram_re),
    .ram_raddr(ram_raddr),
    .rd_data(rd_data),
    .discard(chan_stop | err_mask_q)
);

`endif

`endif
