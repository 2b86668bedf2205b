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
  localparam int unsigned SLOTS = 2 ** WT_SLOT_W;

  typedef logic [HI_W-1:0] hi_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [OFF_W-1:0] off_t;
  typedef logic [WT_SEQ_W-1:0] seq_t;
  typedef logic [PROV_W-1:0] prov_index_t;
  typedef logic [WT_SLOT_W-1:0] slot_index_t;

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

  // STATE
  logic [WT_FEEDS-1:0] feed_init;
  logic [WT_FEEDS-1:0] feed_starting;  // first header last cycle, upper base being filled in
  hi_t [WT_FEEDS-1:0] base_hi;
  hi_t [WT_FEEDS-1:0] base_hi_next;
  lo_t [WT_FEEDS-1:0] base_lo;
  off_t [WT_FEEDS-1:0] next_off;  // next expected minus base
  seq_state_e state[WT_FEEDS][WINDOW];

  prov_state_e prov_state[PROVS];
  seq_t prov_seq[PROVS];
  wt_story_t prov_story[PROVS];

  slot_t slot[SLOTS];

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

  logic adv_valid;
  prov_index_t adv_entry;
  logic adv_inside;
  logic adv_above;
  logic adv_quiet;
  hi_t adv_move_hi;  // base after a move, seq + 1 - PAST
  hi_t adv_move_hi_next;
  lo_t adv_move_lo;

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
  // Each header is compared against every feed and the feed field picks the results late, so
  // the feed does not steer the wide base registers.
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_in_window;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_above;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_missing;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_prov_hit;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_start_hit;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_carry;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_ahead;
  lo_t  [WT_LANES-1:0][WT_FEEDS-1:0] feed_offset;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      hi_t seq_hi;
      lo_t seq_lo;
      seq_hi = hdr_seq[l][WT_SEQ_W-1:LO_W];
      seq_lo = hdr_seq[l][LO_W-1:0];
      for (int g = 0; g < WT_FEEDS; g++) begin
        seq_state_e entry;
        feed_in_window[l][g] = covers(hdr_seq[l], base_hi[g], base_hi_next[g], base_lo[g]);
        feed_start_hit[l][g] = hdr_seq[l] == {base_hi[g], base_lo[g]};
        feed_above[l][g] = seq_hi > base_hi[g];
        feed_offset[l][g] = seq_lo - base_lo[g];
        feed_ahead[l][g] = ahead_mask[g][seq_lo];
        // A slide to this header wraps the low base if the new low base is below the old one
        feed_carry[l][g] = lo_t'(seq_lo + lo_t'(1) - lo_t'(PAST)) < base_lo[g];

        entry = state[g][seq_lo];
        for (int m = 0; m < WT_LANES; m++) begin
          if (mark_valid[m] && mark_feed[m] == wt_feed_t'(g) && mark_index[m] == seq_lo) begin
            entry = SEQ_ACTIVE;
          end
        end
        if (slide_mask[g][seq_lo]) begin
          entry = SEQ_MISSING;
        end
        feed_missing[l][g]  = entry == SEQ_MISSING;

        feed_prov_hit[l][g] = 1'b0;
        for (int m = 0; m < WT_LANES; m++) begin
          if (prov_state[g*WT_LANES+m] != PROV_FREE && prov_seq[g*WT_LANES+m] == hdr_seq[l]) begin
            feed_prov_hit[l][g] = 1'b1;
          end
        end
      end
    end
  end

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
  // A verdict is for the story open on its lane; its slot record is written then, because a
  // long frame can outlive sixteen story numbers of the other lane.
  slot_t [WT_LANES-1:0] decide_slot;
  logic  [WT_LANES-1:0] decide_match;
  logic  [WT_LANES-1:0] settle;
  logic  [WT_LANES-1:0] received;
  logic  [WT_LANES-1:0] received_prov;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      prov_index_t index;
      index = prov_index_t'(frame_feed[l] * WT_LANES + l);
      received[l] = verdict_valid[l] && !verdict_fcs_bad[l] && !frame_provisional[l] &&
          covers(frame_seq[l], base_hi[frame_feed[l]], base_hi_next[frame_feed[l]],
                 base_lo[frame_feed[l]]);
      received_prov[l] = verdict_valid[l] && !verdict_fcs_bad[l] && frame_provisional[l] &&
          prov_state[index] == PROV_ACTIVE && prov_seq[index] == frame_seq[l];

      decide_slot[l] = slot[slot_index_t'(decide_story[l])];
      decide_match[l] = decide_valid[l] && decide_slot[l].outstanding &&
          decide_slot[l].story == decide_story[l];
      settle[l] = decide_match[l] && decide_slot[l].fcs_bad;
    end
  end

  // ADVANCE ENGINE
  // A provisional entry with a good FCS is placed while no header of its feed is decided in
  // the cycle it is examined or the cycle it is applied, so the base cannot move in between.
  logic        [WT_FEEDS-1:0] quiet;
  logic                       any_good;
  prov_index_t                pick;
  wt_feed_t                   pick_feed;
  logic                       pick_inside;
  logic                       pick_above;
  seq_t                       pick_seq;
  logic                       pick_borrow;
  logic                       adv_apply;
  wt_feed_t                   adv_feed;
  seq_t                       adv_seq;
  lo_t                        adv_offset;
  logic                       adv_ahead;
  logic                       adv_move;
  off_t                       move_distance;

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      quiet[g] = 1'b1;
      for (int l = 0; l < WT_LANES; l++) begin
        if (hdr_valid[l] && hdr_feed[l] == wt_feed_t'(g)) begin
          quiet[g] = 1'b0;
        end
      end
    end

    any_good = 1'b0;
    pick = '0;
    for (int p = PROVS - 1; p >= 0; p--) begin
      if (prov_state[p] == PROV_GOOD) begin
        any_good = 1'b1;
        pick = prov_index_t'(p);
      end
    end
    pick_feed = pick[PROV_W-1:1];
    pick_seq = prov_seq[pick];
    pick_inside = covers(pick_seq, base_hi[pick_feed], base_hi_next[pick_feed], base_lo[pick_feed]);
    pick_above = !pick_inside && pick_seq[WT_SEQ_W-1:LO_W] > base_hi[pick_feed];
    pick_borrow = pick_seq[LO_W-1:0] < lo_t'(PAST - 1);

    adv_feed = adv_entry[PROV_W-1:1];
    adv_seq = prov_seq[adv_entry];
    adv_apply = adv_valid && adv_quiet && quiet[adv_feed];
    adv_offset = adv_seq[LO_W-1:0] - base_lo[adv_feed];
    adv_ahead = adv_apply && adv_inside && {1'b0, adv_offset} >= next_off[adv_feed];
    adv_move = adv_apply && adv_above;

    if ((adv_move_hi == base_hi[adv_feed]) ||
        (adv_move_hi == base_hi_next[adv_feed] && adv_move_lo < base_lo[adv_feed])) begin
      move_distance = {1'b0, adv_move_lo - base_lo[adv_feed]};
    end else begin
      move_distance = off_t'(WINDOW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_valid        <= 1'b0;
      adv_entry        <= '0;
      adv_inside       <= 1'b0;
      adv_above        <= 1'b0;
      adv_quiet        <= 1'b0;
      adv_move_hi      <= '0;
      adv_move_hi_next <= '0;
      adv_move_lo      <= '0;
    end else if (adv_apply) begin
      adv_valid <= 1'b0;
    end else begin
      adv_valid <= any_good;
      adv_entry <= pick;
      adv_inside <= pick_inside;
      adv_above <= pick_above;
      adv_quiet <= quiet[pick_feed];
      adv_move_lo <= pick_seq[LO_W-1:0] - lo_t'(PAST - 1);
      adv_move_hi <= pick_borrow ? ~increment(
          ~pick_seq[WT_SEQ_W-1:LO_W]
      ) : pick_seq[WT_SEQ_W-1:LO_W];
      adv_move_hi_next <= pick_borrow ? pick_seq[WT_SEQ_W-1:LO_W] : increment(
          pick_seq[WT_SEQ_W-1:LO_W]
      );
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
  lo_t        [WT_FEEDS-1:0] base_lo_d;
  off_t       [WT_FEEDS-1:0] next_off_d;
  off_t       [WT_FEEDS-1:0] slide_count_d;
  logic       [WT_FEEDS-1:0] feed_init_d;
  seq_state_e                state_d        [WT_FEEDS][WINDOW];

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      logic [WT_LANES-1:0] on;
      logic                pick_b;
      logic                move_here;

      base_hi_d[g] = base_hi[g];
      base_hi_next_d[g] = base_hi_next[g];
      base_lo_d[g] = base_lo[g];
      next_off_d[g] = next_off[g];
      slide_count_d[g] = '0;
      feed_init_d[g] = feed_init[g];
      if (feed_starting[g]) begin
        base_hi_next_d[g] = increment(base_hi[g]);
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
            base_hi_d[g] = base_hi_next[g];
            base_hi_next_d[g] = increment(base_hi_next[g]);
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
            base_hi_d[g] = base_hi_next[g];
            base_hi_next_d[g] = increment(base_hi_next[g]);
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

  // STORY SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SLOTS; k++) begin
        slot[k] <= '0;
      end
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        if (decide_match[l]) begin
          slot[slot_index_t'(decide_story[l])].outstanding <= 1'b0;
        end
      end
      for (int l = 0; l < WT_LANES; l++) begin
        if (verdict_valid[l]) begin
          slot[slot_index_t'(verdict_story[l])] <= '{
              outstanding: 1'b1,
              fcs_bad: verdict_fcs_bad[l],
              story: verdict_story[l],
              feed: frame_feed[l],
              seq: frame_seq[l],
              provisional: frame_provisional[l],
              line: 1'(l)
          };
        end
      end
    end
  end

  // EVENTS
  // Header gap runs end at the winner: from next expected, or from just above the nearer
  // winner when both lanes win ahead on one feed. Only the run length is worked out in the
  // decision cycle.
  logic      [WT_LANES-1:0] gap_valid;
  wt_feed_t  [WT_LANES-1:0] gap_feed;
  wt_story_t [WT_LANES-1:0] gap_story;
  wt_stamp_t                gap_cycle;
  seq_t      [WT_LANES-1:0] gap_end;
  off_t      [WT_LANES-1:0] gap_length;
  logic      [WT_LANES-1:0] gap_valid_d;
  off_t      [WT_LANES-1:0] gap_length_d;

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

  // The first sequence is the winner's minus the run, one 32-bit half a cycle
  localparam int unsigned HALF_W = WT_SEQ_W / 2;

  logic      [WT_LANES-1:0]             half_valid;
  wt_feed_t  [WT_LANES-1:0]             half_feed;
  wt_story_t [WT_LANES-1:0]             half_story;
  wt_stamp_t                            half_cycle;
  off_t      [WT_LANES-1:0]             half_length;
  logic      [WT_LANES-1:0][HALF_W-1:0] half_end_hi;
  logic      [WT_LANES-1:0][  HALF_W:0] half_first_lo;  // with the borrow on top

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_valid     <= '0;
      gap_feed      <= '0;
      gap_story     <= '0;
      gap_cycle     <= '0;
      gap_end       <= '0;
      gap_length    <= '0;
      half_valid    <= '0;
      half_feed     <= '0;
      half_story    <= '0;
      half_cycle    <= '0;
      half_length   <= '0;
      half_end_hi   <= '0;
      half_first_lo <= '0;
    end else begin
      gap_valid   <= gap_valid_d;
      gap_feed    <= hdr_feed;
      gap_story   <= win_story;
      gap_cycle   <= cycle;
      gap_end     <= hdr_seq;
      gap_length  <= gap_length_d;
      half_valid  <= gap_valid;
      half_feed   <= gap_feed;
      half_story  <= gap_story;
      half_cycle  <= gap_cycle;
      half_length <= gap_length;
      for (int l = 0; l < WT_LANES; l++) begin
        half_end_hi[l]   <= gap_end[l][WT_SEQ_W-1:HALF_W];
        half_first_lo[l] <= {1'b0, gap_end[l][HALF_W-1:0]} - (HALF_W + 1)'(gap_length[l]);
      end
    end
  end

  // Runs found by a placed provisional entry
  wt_arb_run #(
      .event_t(event_t)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .run_valid(adv_move || (adv_ahead && {1'b0, adv_offset} != next_off[adv_feed])),
      .run_lane(adv_entry[0]),
      .run_feed(adv_feed),
      .run_story(prov_story[adv_entry]),
      .run_cycle(cycle),
      .run_first(base_plus(
          base_hi[adv_feed], base_hi_next[adv_feed], base_lo[adv_feed], next_off[adv_feed]
      )),
      .run_end(adv_seq),
      .gap_event(move_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < WT_LANES; l++) begin
        gap_event[l]    <= '0;
        revert_event[l] <= '0;
      end
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        gap_event[l] <= '0;
        gap_event[l].valid <= half_valid[l];
        gap_event[l].event_rec.kind <= WT_EV_GAP;
        gap_event[l].event_rec.lane <= 1'(l);
        gap_event[l].event_rec.feed <= half_feed[l];
        gap_event[l].event_rec.story <= half_story[l];
        gap_event[l].event_rec.cycle <= half_cycle;
        gap_event[l].event_rec.seq <= {
          half_end_hi[l] - HALF_W'(half_first_lo[l][HALF_W]), half_first_lo[l][HALF_W-1:0]
        };
        gap_event[l].event_rec.story_id <= WT_SID_W'(half_length[l]);

        revert_event[l] <= '0;
        revert_event[l].valid <= settle[l] && !decide_close[l] && !decide_slot[l].provisional;
        revert_event[l].event_rec.kind <= WT_EV_REVERT;
        revert_event[l].event_rec.lane <= decide_slot[l].line;
        revert_event[l].event_rec.feed <= decide_slot[l].feed;
        revert_event[l].event_rec.story <= decide_slot[l].story;
        revert_event[l].event_rec.cycle <= cycle;
        revert_event[l].event_rec.seq <= decide_slot[l].seq;
        revert_event[l].event_rec.story_id <= WT_SID_W'(1);
      end
    end
  end

  // ASSERTIONS
  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    // A marked entry was missing before the mark, so no sequence wins twice
    a_mark_was_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid[l] && !slide_mask[mark_feed[l]][mark_index[l]]
      |-> state[mark_feed[l]][mark_index[l]] == SEQ_MISSING)
    else $error("wt_arb_seq: lane %0d won an entry that was not missing", l);

    a_decide_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) decide_valid[l] |-> decide_match[l])
    else $error("wt_arb_seq: decide on port %0d without an outstanding verdict", l);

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

  a_two_decides_one_story :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid[0] && decide_valid[1] |-> decide_story[0] != decide_story[1])
  else $error("wt_arb_seq: two decides for one story");

  for (genvar g = 0; g < WT_FEEDS; g++) begin : g_feed_assert
    a_provisional_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(prov_state[2*g] != PROV_FREE && prov_state[2*g+1] != PROV_FREE &&
        prov_seq[2*g] == prov_seq[2*g+1]))
    else $error("wt_arb_seq: feed %0d holds one sequence in two provisional entries", g);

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
