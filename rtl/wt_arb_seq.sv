// Sequence windows, provisional entries and story slots of the feeds, shared by both lanes.
module wt_arb_seq
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type event_t = wt_event_req_t
) (
    input logic clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wt_stamp_t cycle,
    input logic [WT_LANES-1:0] hdr_valid,
    input wt_feed_t [WT_LANES-1:0] hdr_feed,
    input logic [WT_LANES-1:0][WT_SEQ_W-1:0] hdr_seq,
    input wt_story_t story_next,
    output logic [WT_LANES-1:0] win,
    output wt_story_t [WT_LANES-1:0] win_story,
    output logic [WT_LANES-1:0] drop_duplicate,
    output logic [WT_LANES-1:0] drop_stale,
    input logic [WT_LANES-1:0] verdict_valid,  // lane's open story, last cycle's eof
    input wt_story_t [WT_LANES-1:0] verdict_story,
    input logic [WT_LANES-1:0] verdict_fcs_bad,
    input logic [WT_LANES-1:0] decide_valid,
    input wt_story_t [WT_LANES-1:0] decide_story,
    input logic [WT_LANES-1:0] decide_close,
    output event_t gap_event[WT_LANES],
    output event_t move_event,
    output event_t revert_event[WT_LANES]
);

  // WIDTHS AND STATES
  localparam int unsigned WINDOW = 64;
  localparam int unsigned LO_W = $clog2(WINDOW);
  localparam int unsigned HI_W = WT_SEQ_W - LO_W;
  localparam int unsigned OFF_W = LO_W + 1;
  localparam int unsigned PAST = 48;  // next expected sits this far above the base after a slide
  localparam int unsigned PROVS = WT_FEEDS * WT_LANES;
  localparam int unsigned PROV_W = $clog2(PROVS);

  typedef logic [HI_W-1:0] hi_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [OFF_W-1:0] off_t;
  typedef logic [WT_SEQ_W-1:0] seq_t;
  typedef logic [PROV_W-1:0] prov_index_t;

  typedef enum logic [1:0] {
    SEQ_MISSING  = 2'd0,
    SEQ_ACTIVE   = 2'd1,
    SEQ_RECEIVED = 2'd2,
    SEQ_CLOSED   = 2'd3
  } seq_state_e;

  typedef enum logic [1:0] {
    PROV_FREE   = 2'd0,
    PROV_ACTIVE = 2'd1,
    PROV_GOOD   = 2'd2,  // good FCS, window move pending
    PROV_CLOSED = 2'd3
  } prov_state_e;

  // Verdict waiting for wt_ord's answer
  typedef struct packed {
    logic outstanding;
    logic fcs_bad;
    wt_story_t story;
    wt_feed_t feed;
    seq_t seq;
    logic provisional;
    logic line;
  } slot_t;

  if (CFG.lines != WT_LANES || CFG.feeds != WT_FEEDS) begin : g_config_check
    $error("wt_arb_seq: built for %0d lines and %0d feeds", WT_LANES, WT_FEEDS);
  end

  // WINDOW HELPERS
  function automatic logic covers(input seq_t seq, input hi_t hi, input hi_t hi_next,
                                  input lo_t lo);
    return (seq[WT_SEQ_W-1:LO_W] == hi && seq[LO_W-1:0] >= lo) ||
        (seq[WT_SEQ_W-1:LO_W] == hi_next && seq[LO_W-1:0] < lo);
  endfunction

  // Base plus a distance of at most 64, from the split base without a long add
  function automatic seq_t base_plus(input hi_t hi, input hi_t hi_next, input lo_t lo,
                                     input off_t distance);
    off_t sum;
    sum = {1'b0, lo} + distance;
    return {sum[LO_W] ? hi_next : hi, sum[LO_W-1:0]};
  endfunction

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
  logic [WT_FEEDS-1:0] feed_init;
  logic [WT_FEEDS-1:0] feed_starting;  // first header last cycle, upper base being filled in
  hi_t [WT_FEEDS-1:0] base_hi;
  hi_t [WT_FEEDS-1:0] base_hi_next;
  hi_t [WT_FEEDS-1:0] base_hi_next2;  // base_hi_next plus one, from the cycle before
  lo_t [WT_FEEDS-1:0] base_lo;
  off_t [WT_FEEDS-1:0] next_off;  // next expected minus base
  seq_state_e state[WT_FEEDS][WINDOW];

  prov_state_e prov_state[PROVS];
  seq_t prov_seq[PROVS];
  wt_story_t prov_story[PROVS];

  // Story open on each lane, for its verdict
  wt_feed_t [WT_LANES-1:0] frame_feed;
  seq_t [WT_LANES-1:0] frame_seq;
  logic [WT_LANES-1:0] frame_provisional;

  // Window writes of the decision cycle land one cycle later and are forwarded meanwhile
  logic [WT_LANES-1:0] mark_valid;
  wt_feed_t [WT_LANES-1:0] mark_feed;
  lo_t [WT_LANES-1:0] mark_index;
  off_t [WT_FEEDS-1:0] slide_count;
  lo_t [WT_FEEDS-1:0] slide_from;
  logic [WT_FEEDS-1:0][WINDOW-1:0] slide_mask;

  // PENDING SLIDE AND NEXT EXPECTED
  // Entries at or past next expected, looked up by a header instead of subtracting its offset
  logic [WT_FEEDS-1:0][WINDOW-1:0] ahead_mask;

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      for (int i = 0; i < WINDOW; i++) begin
        slide_mask[g][i] = {1'b0, lo_t'(i) - slide_from[g]} < slide_count[g];
        ahead_mask[g][i] = {1'b0, lo_t'(i) - base_lo[g]} >= next_off[g];
      end
    end
  end

  // HEADER COMPARES
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_in_window;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_above;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_missing;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_prov_hit;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_start_hit;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_carry;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_ahead;
  lo_t  [WT_LANES-1:0][WT_FEEDS-1:0] feed_offset;
  logic [WT_FEEDS-1:0][  WINDOW-1:0] missing;
  logic [   PROVS-1:0]               prov_held;

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      for (int i = 0; i < WINDOW; i++) begin
        missing[g][i] = state[g][i] == SEQ_MISSING;
      end
    end
    for (int p = 0; p < PROVS; p++) begin
      prov_held[p] = prov_state[p] != PROV_FREE;
    end
  end

  wt_arb_cmp #(
      .PAST(PAST)
  ) u_cmp (
      .hdr_seq(hdr_seq),
      .base_hi(base_hi),
      .base_hi_next(base_hi_next),
      .base_lo(base_lo),
      .missing(missing),
      .mark_valid(mark_valid),
      .mark_feed(mark_feed),
      .mark_index(mark_index),
      .slide_mask(slide_mask),
      .ahead_mask(ahead_mask),
      .prov_held(prov_held),
      .prov_seq(prov_seq),
      .feed_in_window(feed_in_window),
      .feed_above(feed_above),
      .feed_missing(feed_missing),
      .feed_prov_hit(feed_prov_hit),
      .feed_start_hit(feed_start_hit),
      .feed_carry(feed_carry),
      .feed_ahead(feed_ahead),
      .feed_offset(feed_offset)
  );

  // HEADER DECISION
  logic [WT_LANES-1:0] in_window;
  logic [WT_LANES-1:0] above;
  logic [WT_LANES-1:0] ahead;
  lo_t  [WT_LANES-1:0] offset;
  logic [WT_LANES-1:0] entry_missing;
  logic [WT_LANES-1:0] prov_hit;
  logic [WT_LANES-1:0] prov_open;
  logic [WT_LANES-1:0] known;
  logic [WT_LANES-1:0] held;
  logic [WT_LANES-1:0] start_hit;
  logic [WT_LANES-1:0] fresh;
  logic [WT_LANES-1:0] win_window;
  logic [WT_LANES-1:0] win_prov;
  logic [WT_LANES-1:0] ahead_win;
  logic                tie;
  logic                shared_init;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      wt_feed_t feed;
      feed = hdr_feed[l];
      in_window[l] = feed_in_window[l][feed];
      above[l] = !in_window[l] && feed_above[l][feed];
      offset[l] = feed_offset[l][feed];
      ahead[l] = feed_ahead[l][feed];
      entry_missing[l] = feed_missing[l][feed];
      prov_hit[l] = feed_prov_hit[l][feed];
      prov_open[l] = prov_state[prov_index_t'(feed*WT_LANES+l)] inside {PROV_FREE, PROV_CLOSED};
      known[l] = hdr_valid[l] && feed_init[feed] && !feed_starting[feed];
      held[l] = hdr_valid[l] && feed_starting[feed];
      start_hit[l] = feed_start_hit[l][feed];
    end

    // Lane A first: a same-cycle tie goes to it, and it alone starts a fresh feed. Any other
    // header of a feed in the cycle of its first header or the next is held provisionally and
    // placed at its good FCS, so the upper base can be filled in off the header path.
    tie = hdr_valid[0] && hdr_valid[1] && hdr_feed[0] == hdr_feed[1] && hdr_seq[0] == hdr_seq[1];
    shared_init = hdr_valid[0] && hdr_valid[1] && hdr_feed[0] == hdr_feed[1] &&
        !feed_init[hdr_feed[0]];

    fresh[0] = hdr_valid[0] && !feed_init[hdr_feed[0]];
    drop_duplicate[0] = (known[0] && (prov_hit[0] || (in_window[0] && !entry_missing[0]))) ||
        (held[0] && start_hit[0]);
    win_window[0] = known[0] && !drop_duplicate[0] && in_window[0];
    win_prov[0] = !drop_duplicate[0] && prov_open[0] && ((known[0] && above[0]) || held[0]);
    win[0] = fresh[0] || win_window[0] || win_prov[0];
    drop_stale[0] = hdr_valid[0] && !win[0] && !drop_duplicate[0];

    fresh[1] = hdr_valid[1] && !feed_init[hdr_feed[1]] && !shared_init;
    drop_duplicate[1] = (tie && win[0]) ||
        (known[1] && (prov_hit[1] || (in_window[1] && !entry_missing[1]))) ||
        (held[1] && start_hit[1]);
    win_window[1] = known[1] && !drop_duplicate[1] && in_window[1];
    win_prov[1] = !drop_duplicate[1] && prov_open[1] &&
        ((known[1] && above[1]) || held[1] || (hdr_valid[1] && shared_init));
    win[1] = fresh[1] || win_window[1] || win_prov[1];
    drop_stale[1] = hdr_valid[1] && !win[1] && !drop_duplicate[1];

    for (int l = 0; l < WT_LANES; l++) begin
      ahead_win[l] = win_window[l] && ahead[l];
    end
    win_story[0] = story_next;
    win_story[1] = story_next + wt_story_t'(win[0]);
  end

  // VERDICTS AND ANSWERS
  slot_t     [WT_LANES-1:0] decide_slot;
  logic      [WT_LANES-1:0] decide_match;
  logic      [WT_LANES-1:0] settle;
  logic      [WT_LANES-1:0] received;
  logic      [WT_LANES-1:0] received_prov;
  logic      [WT_LANES-1:0] slot_fcs_bad;
  wt_story_t [WT_LANES-1:0] slot_story;
  wt_feed_t  [WT_LANES-1:0] slot_feed;
  seq_t      [WT_LANES-1:0] slot_seq;
  logic      [WT_LANES-1:0] slot_provisional;
  logic      [WT_LANES-1:0] slot_line;

  wt_arb_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .verdict_valid(verdict_valid),
      .verdict_story(verdict_story),
      .verdict_fcs_bad(verdict_fcs_bad),
      .frame_feed(frame_feed),
      .frame_seq(frame_seq),
      .frame_provisional(frame_provisional),
      .decide_valid(decide_valid),
      .decide_story(decide_story),
      .decide_match(decide_match),
      .slot_fcs_bad(slot_fcs_bad),
      .slot_story(slot_story),
      .slot_feed(slot_feed),
      .slot_seq(slot_seq),
      .slot_provisional(slot_provisional),
      .slot_line(slot_line)
  );


  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      prov_index_t index;
      index = prov_index_t'(frame_feed[l] * WT_LANES + l);
      received[l] = verdict_valid[l] && !verdict_fcs_bad[l] && !frame_provisional[l] &&
          covers(frame_seq[l], base_hi[frame_feed[l]], base_hi_next[frame_feed[l]],
                 base_lo[frame_feed[l]]);
      received_prov[l] = verdict_valid[l] && !verdict_fcs_bad[l] && frame_provisional[l] &&
          prov_state[index] == PROV_ACTIVE && prov_seq[index] == frame_seq[l];

      decide_slot[l] = '{
          outstanding: decide_match[l],
          fcs_bad: slot_fcs_bad[l],
          story: slot_story[l],
          feed: slot_feed[l],
          seq: slot_seq[l],
          provisional: slot_provisional[l],
          line: slot_line[l]
      };
      settle[l] = decide_match[l] && slot_fcs_bad[l];
    end
  end


  // PLACEMENT
  logic        [PROVS-1:0] prov_good;
  logic                    adv_apply;
  prov_index_t             adv_entry;
  wt_feed_t                adv_feed;
  seq_t                    adv_seq;
  logic                    adv_inside;
  lo_t                     adv_offset;
  logic                    adv_ahead;
  logic                    adv_move;
  off_t                    move_distance;
  hi_t                     adv_move_hi;
  hi_t                     adv_move_hi_next;
  hi_t                     adv_move_hi_next2;
  lo_t                     adv_move_lo;

  always_comb begin
    for (int p = 0; p < PROVS; p++) begin
      prov_good[p] = prov_state[p] == PROV_GOOD;
    end
  end

  wt_arb_place #(
      .PAST(PAST)
  ) u_place (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_valid(hdr_valid),
      .hdr_feed(hdr_feed),
      .prov_good(prov_good),
      .prov_seq(prov_seq),
      .base_hi(base_hi),
      .base_hi_next(base_hi_next),
      .base_lo(base_lo),
      .next_off(next_off),
      .adv_apply(adv_apply),
      .adv_entry(adv_entry),
      .adv_feed(adv_feed),
      .adv_seq(adv_seq),
      .adv_inside(adv_inside),
      .adv_offset(adv_offset),
      .adv_ahead(adv_ahead),
      .adv_move(adv_move),
      .move_distance(move_distance),
      .adv_move_hi(adv_move_hi),
      .adv_move_hi_next(adv_move_hi_next),
      .adv_move_hi_next2(adv_move_hi_next2),
      .adv_move_lo(adv_move_lo)
  );

  // WINDOW WRITES
  // Verdicts, answers, closed provisional entries and placed provisional entries
  localparam int unsigned WRITES = 2 * WT_LANES + PROVS + 1;
  localparam int unsigned WRITE_ADVANCE = WRITES - 1;

  logic       [WRITES-1:0] write_valid;
  wt_feed_t                write_feed  [WRITES];
  lo_t                     write_index [WRITES];
  seq_state_e              write_state [WRITES];
  logic       [ PROVS-1:0] scrub;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      wt_feed_t decide_feed;
      decide_feed = decide_slot[l].feed;
      write_valid[l] = received[l];
      write_feed[l] = frame_feed[l];
      write_index[l] = frame_seq[l][LO_W-1:0];
      write_state[l] = SEQ_RECEIVED;

      write_valid[WT_LANES+l] = settle[l] && !decide_slot[l].provisional &&
          covers(decide_slot[l].seq, base_hi[decide_feed], base_hi_next[decide_feed],
                 base_lo[decide_feed]);
      write_feed[WT_LANES+l] = decide_feed;
      write_index[WT_LANES+l] = decide_slot[l].seq[LO_W-1:0];
      write_state[WT_LANES+l] = decide_close[l] ? SEQ_CLOSED : SEQ_MISSING;
    end

    // A closed provisional entry the window has reached moves into the window
    for (int p = 0; p < PROVS; p++) begin
      wt_feed_t feed;
      feed = wt_feed_t'(p / WT_LANES);
      scrub[p] = prov_state[p] == PROV_CLOSED &&
          covers(prov_seq[p], base_hi[feed], base_hi_next[feed], base_lo[feed]);
      write_valid[2*WT_LANES+p] = scrub[p];
      write_feed[2*WT_LANES+p] = feed;
      write_index[2*WT_LANES+p] = prov_seq[p][LO_W-1:0];
      write_state[2*WT_LANES+p] = SEQ_CLOSED;
    end

    write_valid[WRITE_ADVANCE] = adv_apply && adv_inside;
    write_feed[WRITE_ADVANCE]  = adv_feed;
    write_index[WRITE_ADVANCE] = adv_seq[LO_W-1:0];
    write_state[WRITE_ADVANCE] = SEQ_RECEIVED;
  end

  // SLIDE CANDIDATES
  // Next expected follows the highest winner and the base trails it by PAST. Each header's
  // slide is worked out before the decision, which then only picks one.
  off_t [WT_LANES-1:0] cand_next;
  logic [WT_LANES-1:0] cand_slide;
  off_t [WT_LANES-1:0] cand_shift;
  lo_t  [WT_LANES-1:0] cand_lo;
  logic [WT_LANES-1:0] cand_carry;
  logic                far_is_b;
  off_t                adv_next;
  off_t                adv_shift;
  off_t                adv_lo_sum;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      cand_next[l] = {1'b0, offset[l]} + off_t'(1);
      cand_slide[l] = cand_next[l] > off_t'(PAST);
      cand_shift[l] = cand_next[l] - off_t'(PAST);
      cand_lo[l] = hdr_seq[l][LO_W-1:0] + lo_t'(1) - lo_t'(PAST);
      cand_carry[l] = feed_carry[l][hdr_feed[l]];
    end
    far_is_b   = offset[1] > offset[0];

    adv_next   = {1'b0, adv_offset} + off_t'(1);
    adv_shift  = adv_next - off_t'(PAST);
    adv_lo_sum = {1'b0, base_lo[adv_feed]} + adv_shift;
  end

  // FEED UPDATE
  hi_t        [WT_FEEDS-1:0] base_hi_d;
  hi_t        [WT_FEEDS-1:0] base_hi_next_d;
  hi_t        [WT_FEEDS-1:0] base_hi_next2_d;
  logic       [WT_FEEDS-1:0] carry;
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
      base_hi_next2_d[g] = increment(base_hi_next[g]);
      carry[g] = 1'b0;
      base_lo_d[g] = base_lo[g];
      next_off_d[g] = next_off[g];
      slide_count_d[g] = '0;
      feed_init_d[g] = feed_init[g];
      if (feed_starting[g]) begin
        base_hi_next_d[g]  = increment(base_hi[g]);
        base_hi_next2_d[g] = increment_two(base_hi[g]);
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
          if (cand_carry[pick_b]) begin
            carry[g] = 1'b1;
            base_hi_d[g] = base_hi_next[g];
            base_hi_next_d[g] = base_hi_next2[g];
          end
        end else begin
          next_off_d[g] = cand_next[pick_b];
        end
      end else if (adv_ahead && adv_feed == wt_feed_t'(g)) begin
        if (adv_next > off_t'(PAST)) begin
          next_off_d[g] = off_t'(PAST);
          slide_count_d[g] = adv_shift;
          base_lo_d[g] = adv_lo_sum[LO_W-1:0];
          if (adv_lo_sum[LO_W]) begin
            carry[g] = 1'b1;
            base_hi_d[g] = base_hi_next[g];
            base_hi_next_d[g] = base_hi_next2[g];
          end
        end else begin
          next_off_d[g] = adv_next;
        end
      end

      // First header of the feed
      for (int l = WT_LANES - 1; l >= 0; l--) begin
        if (fresh[l] && hdr_feed[l] == wt_feed_t'(g)) begin
          feed_init_d[g] = 1'b1;
          base_hi_d[g]   = hdr_seq[l][WT_SEQ_W-1:LO_W];
          base_lo_d[g]   = hdr_seq[l][LO_W-1:0];
          next_off_d[g]  = off_t'(1);
        end
      end

      // Move to a provisional entry above the window
      move_here = adv_move && adv_feed == wt_feed_t'(g);
      if (move_here) begin
        base_hi_d[g] = adv_move_hi;
        base_hi_next_d[g] = adv_move_hi_next;
        base_hi_next2_d[g] = adv_move_hi_next2;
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
          if (adv_seq[LO_W-1:0] == lo_t'(i)) begin
            state_d[g][i] = SEQ_RECEIVED;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_init         <= '0;
      feed_starting     <= '0;
      base_hi           <= '0;
      base_hi_next      <= '0;
      base_hi_next2     <= '0;
      base_lo           <= '0;
      next_off          <= '0;
      slide_count       <= '0;
      slide_from        <= '0;
      mark_valid        <= '0;
      mark_feed         <= '0;
      mark_index        <= '0;
      frame_feed        <= '0;
      frame_seq         <= '0;
      frame_provisional <= '0;
      for (int g = 0; g < WT_FEEDS; g++) begin
        for (int i = 0; i < WINDOW; i++) begin
          state[g][i] <= SEQ_MISSING;
        end
      end
    end else begin
      feed_init     <= feed_init_d;
      feed_starting <= feed_init_d & ~feed_init;
      base_hi       <= base_hi_d;
      base_hi_next  <= base_hi_next_d;
      base_hi_next2 <= base_hi_next2_d;
      base_lo       <= base_lo_d;
      next_off      <= next_off_d;
      slide_count   <= slide_count_d;
      slide_from    <= base_lo;
      for (int l = 0; l < WT_LANES; l++) begin
        mark_valid[l] <= fresh[l] || win_window[l];
        mark_feed[l]  <= hdr_feed[l];
        mark_index[l] <= hdr_seq[l][LO_W-1:0];
        if (hdr_valid[l]) begin
          frame_feed[l]        <= hdr_feed[l];
          frame_seq[l]         <= hdr_seq[l];
          frame_provisional[l] <= win_prov[l];
        end
      end
      for (int g = 0; g < WT_FEEDS; g++) begin
        for (int i = 0; i < WINDOW; i++) begin
          state[g][i] <= state_d[g][i];
        end
      end
    end
  end

  // PROVISIONAL ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PROVS; p++) begin
        prov_state[p] <= PROV_FREE;
        prov_seq[p]   <= '0;
        prov_story[p] <= '0;
      end
    end else begin
      for (int p = 0; p < PROVS; p++) begin
        if (scrub[p]) begin
          prov_state[p] <= PROV_FREE;
        end
      end

      for (int l = 0; l < WT_LANES; l++) begin
        prov_index_t index;

        index = prov_index_t'(decide_slot[l].feed * WT_LANES + decide_slot[l].line);
        if (settle[l] && decide_slot[l].provisional && prov_state[index] == PROV_ACTIVE &&
            prov_seq[index] == decide_slot[l].seq) begin
          prov_state[index] <= decide_close[l] ? PROV_CLOSED : PROV_FREE;
        end

        if (received_prov[l]) begin
          prov_state[prov_index_t'(frame_feed[l]*WT_LANES+l)] <= PROV_GOOD;
        end
      end

      if (adv_apply) begin
        prov_state[adv_entry] <= PROV_FREE;
      end

      // New provisional winners
      for (int l = 0; l < WT_LANES; l++) begin
        if (win_prov[l]) begin
          prov_state[prov_index_t'(hdr_feed[l]*WT_LANES+l)] <= PROV_ACTIVE;
          prov_seq[prov_index_t'(hdr_feed[l]*WT_LANES+l)]   <= hdr_seq[l];
          prov_story[prov_index_t'(hdr_feed[l]*WT_LANES+l)] <= win_story[l];
        end
      end
    end
  end

  // EVENTS
  // Header gap runs end at the winner: from next expected, or from just above the nearer
  // winner when both lanes win ahead on one feed. Only the run length is worked out in the
  // decision cycle.
  logic [WT_LANES-1:0] gap_valid_d;
  off_t [WT_LANES-1:0] gap_length_d;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      off_t run_near;
      off_t run_far;
      logic behind_other;
      run_near = {1'b0, offset[l]} - next_off[hdr_feed[l]];
      run_far = {1'b0, offset[l]} - {1'b0, offset[1-l]} - off_t'(1);
      behind_other = ahead_win[0] && ahead_win[1] && hdr_feed[0] == hdr_feed[1] &&
          offset[l] > offset[1-l];
      gap_length_d[l] = behind_other ? run_far : run_near;
      gap_valid_d[l] = ahead_win[l] && gap_length_d[l] != '0;
    end
  end

  // Gap and revert records
  logic      [WT_LANES-1:0] revert_valid;
  logic      [WT_LANES-1:0] revert_line;
  wt_feed_t  [WT_LANES-1:0] revert_feed;
  wt_story_t [WT_LANES-1:0] revert_story;
  seq_t      [WT_LANES-1:0] revert_seq;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      revert_valid[l] = settle[l] && !decide_close[l] && !decide_slot[l].provisional;
      revert_line[l]  = decide_slot[l].line;
      revert_feed[l]  = decide_slot[l].feed;
      revert_story[l] = decide_slot[l].story;
      revert_seq[l]   = decide_slot[l].seq;
    end
  end

  wt_arb_gap #(
      .event_t(event_t)
  ) u_gap (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .gap_valid(gap_valid_d),
      .gap_length(gap_length_d),
      .hdr_feed(hdr_feed),
      .hdr_seq(hdr_seq),
      .win_story(win_story),
      .run_valid(adv_move || (adv_ahead && {1'b0, adv_offset} != next_off[adv_feed])),
      .run_lane(adv_entry[0]),
      .run_feed(adv_feed),
      .run_story(prov_story[adv_entry]),
      .run_first(base_plus(
          base_hi[adv_feed], base_hi_next[adv_feed], base_lo[adv_feed], next_off[adv_feed]
      )),
      .run_end(adv_seq),
      .revert_valid(revert_valid),
      .revert_line(revert_line),
      .revert_feed(revert_feed),
      .revert_story(revert_story),
      .revert_seq(revert_seq),
      .gap_event(gap_event),
      .move_event(move_event),
      .revert_event(revert_event)
  );

  // ASSERTIONS
  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    // A marked entry was missing before the mark, so no sequence wins twice
    a_mark_was_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid[l] && !slide_mask[mark_feed[l]][mark_index[l]]
      |-> state[mark_feed[l]][mark_index[l]] == SEQ_MISSING)
    else $error("wt_arb_seq: lane %0d won an entry that was not missing", l);

    a_one_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(win[l] && drop_duplicate[l]) && !(hdr_valid[l] && drop_stale[l] && win[l]))
    else $error("wt_arb_seq: lane %0d header with two decisions", l);

    // A good provisional winner still holds its entry when its verdict comes
    a_provisional_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid[l] && !verdict_fcs_bad[l] && frame_provisional[l] |-> received_prov[l])
    else $error("wt_arb_seq: lane %0d provisional entry lost before its verdict", l);
  end

  for (genvar g = 0; g < WT_FEEDS; g++) begin : g_feed_assert
    a_provisional_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(prov_state[2*g] != PROV_FREE && prov_state[2*g+1] != PROV_FREE &&
        prov_seq[2*g] == prov_seq[2*g+1]))
    else $error("wt_arb_seq: feed %0d holds one sequence in two provisional entries", g);

    // A slide wraps the low base at most once in four cycles, so the plus-one copy that trails
    // the upper base by a cycle is current whenever a wrap takes it
    a_carry_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      carry[g] |-> base_hi_next2[g] == hi_t'(base_hi_next[g] + hi_t'(1)))
    else $error("wt_arb_seq: feed %0d upper base wrapped with a stale increment", g);

    a_next_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      feed_init[g] |-> next_off[g] >= off_t'(1) && next_off[g] <= off_t'(WINDOW))
    else $error("wt_arb_seq: feed %0d next expected outside its window", g);

    // The examined window is still the window when the entry is placed
    a_advance_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      adv_apply && adv_feed == wt_feed_t'(g)
      |-> prov_state[adv_entry] == PROV_GOOD && $stable(
        base_lo[g]
    ) && $stable(
        base_hi[g]
    ) && $stable(
        next_off[g]
    ))
    else $error("wt_arb_seq: provisional entry of feed %0d placed against a moved window", g);
  end

endmodule
