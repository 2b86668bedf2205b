// Sequence window of each feed: entry states, split base and next expected.
module wt_arb_window
  import wt_pkg::*;
#(
    parameter  int unsigned PAST   = 48,
    localparam int unsigned WINDOW = 64,
    localparam int unsigned LO_W   = $clog2(WINDOW),
    localparam int unsigned HI_W   = WT_SEQ_W - LO_W,
    localparam int unsigned OFF_W  = LO_W + 1,
    localparam int unsigned PROVS  = WT_FEEDS * WT_LANES
) (
    input logic clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wt_feed_t [WT_LANES-1:0] hdr_feed,
    input logic [WT_LANES-1:0][WT_SEQ_W-1:0] hdr_seq,
    input logic [WT_LANES-1:0] fresh,  // first header of its feed
    input logic [WT_LANES-1:0] win_window,
    input logic [WT_LANES-1:0] ahead_win,  // window winner at or past next expected
    input logic [WT_LANES-1:0][LO_W-1:0] offset,
    input logic [WT_LANES-1:0][LO_W-1:0] shift,  // offset + 1 - PAST
    input logic [WT_LANES-1:0] slide,  // offset at or past PAST
    input logic far_is_b,  // lane B's offset above lane A's, when both are on one feed
    input logic [WT_LANES-1:0] hdr_carry,  // a slide to this header wraps the low base
    input logic [WT_LANES-1:0] received,
    input wt_feed_t [WT_LANES-1:0] received_feed,
    input logic [WT_LANES-1:0][LO_W-1:0] received_index,
    input logic [WT_LANES-1:0] settle_write,  // bad FCS answer inside the window
    input wt_feed_t [WT_LANES-1:0] settle_feed,
    input logic [WT_LANES-1:0][LO_W-1:0] settle_index,
    input logic [WT_LANES-1:0] settle_close,
    input logic [PROVS-1:0] scrub,  // closed provisional entry reached by the window
    input logic [PROVS-1:0][LO_W-1:0] scrub_index,
    input logic adv_apply,
    input wt_feed_t adv_feed,
    input logic [LO_W-1:0] adv_index,
    input logic adv_inside,
    input logic [LO_W-1:0] adv_offset,
    input logic adv_ahead,
    input logic adv_move,
    input logic [OFF_W-1:0] move_distance,
    input logic [HI_W-1:0] adv_move_hi,
    input logic [HI_W-1:0] adv_move_hi_next,
    input logic [HI_W-1:0] adv_move_hi_next2,
    input logic [LO_W-1:0] adv_move_lo,
    output logic [WT_FEEDS-1:0] feed_init,
    output logic [WT_FEEDS-1:0] feed_starting,  // first header last cycle, upper base being filled in
    output logic [WT_FEEDS-1:0][HI_W-1:0] base_hi,
    output logic [WT_FEEDS-1:0][HI_W-1:0] base_hi_next,
    output logic [WT_FEEDS-1:0][LO_W-1:0] base_lo,
    output logic [WT_FEEDS-1:0][OFF_W-1:0] next_off,  // next expected minus base
    output logic [WT_FEEDS-1:0][WINDOW-1:0] missing,
    output logic [WT_LANES-1:0] mark_valid,  // entry won last cycle, state written this cycle
    output wt_feed_t [WT_LANES-1:0] mark_feed,
    output logic [WT_LANES-1:0][LO_W-1:0] mark_index,
    output logic [WT_FEEDS-1:0][WINDOW-1:0] slide_mask,
    output logic [WT_FEEDS-1:0][WINDOW-1:0] ahead_mask
);

  // WIDTHS AND STATES
  typedef logic [HI_W-1:0] hi_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [OFF_W-1:0] off_t;

  typedef enum logic [1:0] {
    SEQ_MISSING  = 2'd0,
    SEQ_ACTIVE   = 2'd1,
    SEQ_RECEIVED = 2'd2,
    SEQ_CLOSED   = 2'd3
  } seq_state_e;

  // Upper part plus one, written as a prefix AND so that it stays log deep
  function automatic hi_t increment(input hi_t value);
    hi_t ones;
    ones = {value[HI_W-2:0], 1'b1};
    for (int span = 1; span < HI_W; span = span * 2) begin
      ones = ones & ((ones << span) | hi_t'((64'd1 << span) - 64'd1));
    end
    return value ^ ones;
  endfunction

  function automatic hi_t increment_two(input hi_t value);
    hi_t half;
    half = increment({1'b0, value[HI_W-1:1]});
    return {half[HI_W-2:0], value[0]};
  endfunction

  // STATE
  // The upper base is kept as three registers with a pending wrap or move, which the next cycle
  // applies by a select. A decision in the header cycle then sets one bit per feed, and the wide
  // registers are loaded from registers only.
  hi_t [WT_FEEDS-1:0] stored_hi;
  hi_t [WT_FEEDS-1:0] stored_hi_next;
  hi_t [WT_FEEDS-1:0] stored_hi_next2;
  logic [WT_FEEDS-1:0] wrap_pending;  // low base wrapped last cycle
  logic [WT_FEEDS-1:0] move_pending;  // moved last cycle, base still in the placement registers
  seq_state_e state[WT_FEEDS][WINDOW];
  off_t [WT_FEEDS-1:0] slide_count;
  lo_t [WT_FEEDS-1:0] slide_from;

  // UPPER BASE
  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      if (move_pending[g]) begin
        base_hi[g] = adv_move_hi;
        base_hi_next[g] = adv_move_hi_next;
      end else if (wrap_pending[g]) begin
        base_hi[g] = stored_hi_next[g];
        base_hi_next[g] = stored_hi_next2[g];
      end else begin
        base_hi[g] = stored_hi[g];
        base_hi_next[g] = stored_hi_next[g];
      end
    end
  end

  // PENDING SLIDE AND NEXT EXPECTED
  // Entries at or past next expected, looked up by a header instead of subtracting its offset
  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      for (int i = 0; i < WINDOW; i++) begin
        slide_mask[g][i] = {1'b0, lo_t'(i) - slide_from[g]} < slide_count[g];
        ahead_mask[g][i] = {1'b0, lo_t'(i) - base_lo[g]} >= next_off[g];
        missing[g][i] = state[g][i] == SEQ_MISSING;
      end
    end
  end

  // WINDOW WRITES
  // Verdicts, answers, closed provisional entries and placed provisional entries
  localparam int unsigned WRITES = 2 * WT_LANES + PROVS + 1;
  localparam int unsigned WRITE_ADVANCE = WRITES - 1;

  logic       [WRITES-1:0] write_valid;
  wt_feed_t                write_feed  [WRITES];
  lo_t                     write_index [WRITES];
  seq_state_e              write_state [WRITES];

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      write_valid[l] = received[l];
      write_feed[l] = received_feed[l];
      write_index[l] = received_index[l];
      write_state[l] = SEQ_RECEIVED;

      write_valid[WT_LANES+l] = settle_write[l];
      write_feed[WT_LANES+l] = settle_feed[l];
      write_index[WT_LANES+l] = settle_index[l];
      write_state[WT_LANES+l] = settle_close[l] ? SEQ_CLOSED : SEQ_MISSING;
    end

    // Closed provisional entries
    for (int p = 0; p < PROVS; p++) begin
      write_valid[2*WT_LANES+p] = scrub[p];
      write_feed[2*WT_LANES+p]  = wt_feed_t'(p / WT_LANES);
      write_index[2*WT_LANES+p] = scrub_index[p];
      write_state[2*WT_LANES+p] = SEQ_CLOSED;
    end

    write_valid[WRITE_ADVANCE] = adv_apply && adv_inside;
    write_feed[WRITE_ADVANCE]  = adv_feed;
    write_index[WRITE_ADVANCE] = adv_index;
    write_state[WRITE_ADVANCE] = SEQ_RECEIVED;
  end

  // SLIDE CANDIDATES
  // Next expected follows the highest winner and the base trails it by PAST. Each header's
  // slide is worked out before the decision, which then only picks one.
  off_t [WT_LANES-1:0] cand_next;
  logic [WT_LANES-1:0] cand_slide;
  off_t [WT_LANES-1:0] cand_shift;
  lo_t  [WT_LANES-1:0] cand_lo;
  off_t                adv_next;
  off_t                adv_shift;
  off_t                adv_lo_sum;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      cand_next[l] = {1'b0, offset[l]} + off_t'(1);
      cand_slide[l] = slide[l];
      cand_shift[l] = {1'b0, shift[l]};
      cand_lo[l] = hdr_seq[l][LO_W-1:0] + lo_t'(1) - lo_t'(PAST);
    end

    adv_next   = {1'b0, adv_offset} + off_t'(1);
    adv_shift  = adv_next - off_t'(PAST);
    adv_lo_sum = {1'b0, base_lo[adv_feed]} + adv_shift;
  end

  // FEED UPDATE
  hi_t        [WT_FEEDS-1:0] base_hi_d;
  hi_t        [WT_FEEDS-1:0] base_hi_next_d;
  hi_t        [WT_FEEDS-1:0] base_hi_next2_d;
  logic       [WT_FEEDS-1:0] wrap_d;
  logic       [WT_FEEDS-1:0] move_d;
  lo_t        [WT_FEEDS-1:0] base_lo_d;
  off_t       [WT_FEEDS-1:0] next_off_d;
  off_t       [WT_FEEDS-1:0] slide_count_d;
  logic       [WT_FEEDS-1:0] feed_init_d;
  seq_state_e                state_d         [WT_FEEDS][WINDOW];

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      logic [WT_LANES-1:0] on;
      logic                pick_b;
      logic                move_here;

      base_hi_d[g] = base_hi[g];
      base_hi_next_d[g] = base_hi_next[g];
      // Plus-one copy, incremented from each register before the select
      if (move_pending[g]) begin
        base_hi_next2_d[g] = adv_move_hi_next2;
      end else if (wrap_pending[g]) begin
        base_hi_next2_d[g] = increment(stored_hi_next2[g]);
      end else begin
        base_hi_next2_d[g] = increment(stored_hi_next[g]);
      end
      wrap_d[g] = 1'b0;
      move_d[g] = 1'b0;
      base_lo_d[g] = base_lo[g];
      next_off_d[g] = next_off[g];
      slide_count_d[g] = '0;
      feed_init_d[g] = feed_init[g];
      if (feed_starting[g]) begin
        base_hi_next_d[g]  = increment(stored_hi[g]);
        base_hi_next2_d[g] = increment_two(stored_hi[g]);
      end

      // Winners ahead of next expected, the farther one when both lanes have one
      for (int l = 0; l < WT_LANES; l++) begin
        on[l] = ahead_win[l] && hdr_feed[l] == wt_feed_t'(g);
      end
      pick_b = on[1] && (!on[0] || far_is_b);
      if (on[0] || on[1]) begin
        if (cand_slide[pick_b]) begin
          next_off_d[g] = off_t'(PAST);
          slide_count_d[g] = cand_shift[pick_b];
          base_lo_d[g] = cand_lo[pick_b];
          wrap_d[g] = hdr_carry[pick_b];
        end else begin
          next_off_d[g] = cand_next[pick_b];
        end
      end else if (adv_ahead && adv_feed == wt_feed_t'(g)) begin
        if (adv_next > off_t'(PAST)) begin
          next_off_d[g] = off_t'(PAST);
          slide_count_d[g] = adv_shift;
          base_lo_d[g] = adv_lo_sum[LO_W-1:0];
          wrap_d[g] = adv_lo_sum[LO_W];
        end else begin
          next_off_d[g] = adv_next;
        end
      end

      // First header of the feed
      for (int l = WT_LANES - 1; l >= 0; l--) begin
        if (fresh[l] && hdr_feed[l] == wt_feed_t'(g)) begin
          feed_init_d[g] = 1'b1;
          wrap_d[g]      = 1'b0;
          base_hi_d[g]   = hdr_seq[l][WT_SEQ_W-1:LO_W];
          base_lo_d[g]   = hdr_seq[l][LO_W-1:0];
          next_off_d[g]  = off_t'(1);
        end
      end

      // Move to a provisional entry above the window
      move_here = adv_move && adv_feed == wt_feed_t'(g);
      if (move_here) begin
        wrap_d[g] = 1'b0;
        move_d[g] = 1'b1;
        base_lo_d[g] = adv_move_lo;
        next_off_d[g] = off_t'(PAST);
      end

      // Entries: forwarded marks and slide, then writes, then a move
      // A write may land in the slot a slide just freed at the top, so it comes after the slide.
      for (int i = 0; i < WINDOW; i++) begin
        state_d[g][i] = state[g][i];
        for (int l = 0; l < WT_LANES; l++) begin
          if (mark_valid[l] && mark_feed[l] == wt_feed_t'(g) && mark_index[l] == lo_t'(i)) begin
            state_d[g][i] = SEQ_ACTIVE;
          end
        end
        if (slide_mask[g][i]) begin
          state_d[g][i] = SEQ_MISSING;
        end
        for (int w = 0; w < WRITES; w++) begin
          if (write_valid[w] && write_feed[w] == wt_feed_t'(g) && write_index[w] == lo_t'(i)) begin
            state_d[g][i] = write_state[w];
          end
        end
        if (move_here) begin
          if ({1'b0, lo_t'(i) - base_lo[g]} < move_distance) begin
            state_d[g][i] = SEQ_MISSING;
          end
          if (adv_index == lo_t'(i)) begin
            state_d[g][i] = SEQ_RECEIVED;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_init       <= '0;
      feed_starting   <= '0;
      stored_hi       <= '0;
      stored_hi_next  <= '0;
      stored_hi_next2 <= '0;
      wrap_pending    <= '0;
      move_pending    <= '0;
      base_lo         <= '0;
      next_off        <= '0;
      slide_count     <= '0;
      slide_from      <= '0;
      mark_valid      <= '0;
      mark_feed       <= '0;
      mark_index      <= '0;
      for (int g = 0; g < WT_FEEDS; g++) begin
        for (int i = 0; i < WINDOW; i++) begin
          state[g][i] <= SEQ_MISSING;
        end
      end
    end else begin
      feed_init       <= feed_init_d;
      feed_starting   <= feed_init_d & ~feed_init;
      stored_hi       <= base_hi_d;
      stored_hi_next  <= base_hi_next_d;
      stored_hi_next2 <= base_hi_next2_d;
      wrap_pending    <= wrap_d;
      move_pending    <= move_d;
      base_lo         <= base_lo_d;
      next_off        <= next_off_d;
      slide_count     <= slide_count_d;
      slide_from      <= base_lo;
      for (int l = 0; l < WT_LANES; l++) begin
        mark_valid[l] <= fresh[l] || win_window[l];
        mark_feed[l]  <= hdr_feed[l];
        mark_index[l] <= hdr_seq[l][LO_W-1:0];
      end
      for (int g = 0; g < WT_FEEDS; g++) begin
        for (int i = 0; i < WINDOW; i++) begin
          state[g][i] <= state_d[g][i];
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    a_slide_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
      slide[l] == (cand_next[l] > off_t'(PAST)) &&
      (!slide[l] || cand_shift[l] == cand_next[l] - off_t'(PAST)))
    else $error("wt_arb_window: lane %0d slide lookup differs from its offset", l);

    // A marked entry was missing before the mark, so no sequence wins twice
    a_mark_was_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid[l] && !slide_mask[mark_feed[l]][mark_index[l]]
      |-> state[mark_feed[l]][mark_index[l]] == SEQ_MISSING)
    else $error("wt_arb_window: lane %0d won an entry that was not missing", l);
  end

  for (genvar g = 0; g < WT_FEEDS; g++) begin : g_feed_assert
    // A pending wrap takes the plus-one copy, which was loaded from the upper base it follows
    a_wrap_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      wrap_pending[g] |-> stored_hi_next2[g] == hi_t'(stored_hi_next[g] + hi_t'(1)))
    else $error("wt_arb_window: feed %0d upper base wrapped with a stale increment", g);

    // The first header clears both, so the upper base being filled in is the stored one
    a_start_stored :
    assert property (@(posedge clk) disable iff (!rst_n)
      feed_starting[g] |-> !wrap_pending[g] && !move_pending[g])
    else $error("wt_arb_window: feed %0d started with a pending wrap or move", g);

    a_move_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      move_pending[g] |-> !wrap_pending[g] && adv_move_hi == $past(
        adv_move_hi
    ) && adv_move_hi_next == $past(
        adv_move_hi_next
    ) && adv_move_hi_next2 == $past(
        adv_move_hi_next2
    ))
    else $error("wt_arb_window: feed %0d move lost its base before it was applied", g);

    a_next_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      feed_init[g] |-> next_off[g] >= off_t'(1) && next_off[g] <= off_t'(WINDOW))
    else $error("wt_arb_window: feed %0d next expected outside its window", g);
  end

endmodule
