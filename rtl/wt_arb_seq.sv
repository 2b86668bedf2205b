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

  // STATE
  logic [WT_FEEDS-1:0] feed_init;
  logic [WT_FEEDS-1:0] feed_starting;  // first header last cycle, upper base being filled in
  hi_t [WT_FEEDS-1:0] base_hi;
  hi_t [WT_FEEDS-1:0] base_hi_next;
  lo_t [WT_FEEDS-1:0] base_lo;
  off_t [WT_FEEDS-1:0] next_off;  // next expected minus base

  prov_state_e prov_state[PROVS];
  seq_t prov_seq[PROVS];
  wt_story_t prov_story[PROVS];

  // Story open on each lane, for its verdict
  wt_feed_t [WT_LANES-1:0] frame_feed;
  seq_t [WT_LANES-1:0] frame_seq;
  logic [WT_LANES-1:0] frame_provisional;

  // Window entries and marks of the last decision, which the compares forward
  logic [WT_FEEDS-1:0][WINDOW-1:0] missing;
  logic [WT_LANES-1:0] mark_valid;
  wt_feed_t [WT_LANES-1:0] mark_feed;
  lo_t [WT_LANES-1:0] mark_index;
  logic [WT_FEEDS-1:0][WINDOW-1:0] slide_mask;
  logic [WT_FEEDS-1:0][WINDOW-1:0] ahead_mask;

  // HEADER COMPARES
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_in_window;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_above;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_missing;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_prov_hit;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_start_hit;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_carry;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_ahead;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_slide;
  logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_below;
  lo_t [WT_LANES-1:0][WT_FEEDS-1:0] feed_offset;
  lo_t [WT_LANES-1:0][WT_FEEDS-1:0] feed_shift;
  logic [PROVS-1:0] prov_held;

  always_comb begin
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
      .feed_slide(feed_slide),
      .feed_below(feed_below),
      .feed_offset(feed_offset),
      .feed_shift(feed_shift)
  );

  // HEADER DECISION
  logic [WT_LANES-1:0] in_window;
  logic [WT_LANES-1:0] above;
  logic [WT_LANES-1:0] ahead;
  lo_t  [WT_LANES-1:0] offset;
  lo_t  [WT_LANES-1:0] shift;
  logic [WT_LANES-1:0] slide;
  logic [WT_LANES-1:0] below;
  logic [WT_LANES-1:0] later;  // offset above the other lane's, on one feed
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
  logic [WT_LANES-1:0] hdr_carry;
  logic                tie;
  logic                shared_init;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      wt_feed_t feed;
      feed = hdr_feed[l];
      in_window[l] = feed_in_window[l][feed];
      above[l] = !in_window[l] && feed_above[l][feed];
      offset[l] = feed_offset[l][feed];
      shift[l] = feed_shift[l][feed];
      slide[l] = feed_slide[l][feed];
      below[l] = feed_below[l][feed];
      ahead[l] = feed_ahead[l][feed];
      entry_missing[l] = feed_missing[l][feed];
      prov_hit[l] = feed_prov_hit[l][feed];
      prov_open[l] = prov_state[prov_index_t'(feed*WT_LANES+l)] inside {PROV_FREE, PROV_CLOSED};
      known[l] = hdr_valid[l] && feed_init[feed] && !feed_starting[feed];
      held[l] = hdr_valid[l] && feed_starting[feed];
      start_hit[l] = feed_start_hit[l][feed];
      hdr_carry[l] = feed_carry[l][feed];
    end

    // Offsets below the low base wrapped, so they are above every other offset. The order is
    // taken from that and the low parts, without the subtract, and holds only on one feed.
    for (int l = 0; l < WT_LANES; l++) begin
      later[l] = below[l] != below[1-l] ? below[l] :
          hdr_seq[l][LO_W-1:0] > hdr_seq[1-l][LO_W-1:0];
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
    // A tie never wins in the window on lane B, because lane A sees the same entry and takes
    // it. Lane A's decision is left out here so that the window update does not wait for it.
    win_window[1] = known[1] && !tie && !prov_hit[1] && entry_missing[1] && in_window[1];
    win_prov[1] = !drop_duplicate[1] && prov_open[1] &&
        ((known[1] && above[1]) || held[1] || (hdr_valid[1] && shared_init));
    win[1] = fresh[1] || win_window[1] || win_prov[1];
    drop_stale[1] = hdr_valid[1] && !win[1] && !drop_duplicate[1];

    for (int l = 0; l < WT_LANES; l++) begin
      ahead_win[l] = win_window[l] && ahead[l];
    end
    win_story[0] = story_next;
    win_story[1] = win[0] ? story_next + wt_story_t'(1) : story_next;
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
  // Bad FCS answers and closed provisional entries inside the window
  logic     [WT_LANES-1:0] settle_write;
  lo_t      [WT_LANES-1:0] received_index;
  wt_feed_t [WT_LANES-1:0] settle_feed;
  lo_t      [WT_LANES-1:0] settle_index;
  logic     [   PROVS-1:0] scrub;
  lo_t      [   PROVS-1:0] scrub_index;
  lo_t                     adv_index;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      wt_feed_t decide_feed;
      decide_feed = decide_slot[l].feed;
      settle_feed[l] = decide_feed;
      settle_index[l] = decide_slot[l].seq[LO_W-1:0];
      received_index[l] = frame_seq[l][LO_W-1:0];
      settle_write[l] = settle[l] && !decide_slot[l].provisional &&
          covers(decide_slot[l].seq, base_hi[decide_feed], base_hi_next[decide_feed],
                 base_lo[decide_feed]);
    end

    // A closed provisional entry the window has reached moves into the window
    for (int p = 0; p < PROVS; p++) begin
      wt_feed_t feed;
      feed = wt_feed_t'(p / WT_LANES);
      scrub[p] = prov_state[p] == PROV_CLOSED &&
          covers(prov_seq[p], base_hi[feed], base_hi_next[feed], base_lo[feed]);
      scrub_index[p] = prov_seq[p][LO_W-1:0];
    end
    adv_index = adv_seq[LO_W-1:0];
  end

  wt_arb_window #(
      .PAST(PAST)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_feed(hdr_feed),
      .hdr_seq(hdr_seq),
      .fresh(fresh),
      .win_window(win_window),
      .ahead_win(ahead_win),
      .offset(offset),
      .shift(shift),
      .slide(slide),
      .far_is_b(later[1]),
      .hdr_carry(hdr_carry),
      .received(received),
      .received_feed(frame_feed),
      .received_index(received_index),
      .settle_write(settle_write),
      .settle_feed(settle_feed),
      .settle_index(settle_index),
      .settle_close(decide_close),
      .scrub(scrub),
      .scrub_index(scrub_index),
      .adv_apply(adv_apply),
      .adv_feed(adv_feed),
      .adv_index(adv_index),
      .adv_inside(adv_inside),
      .adv_offset(adv_offset),
      .adv_ahead(adv_ahead),
      .adv_move(adv_move),
      .move_distance(move_distance),
      .adv_move_hi(adv_move_hi),
      .adv_move_hi_next(adv_move_hi_next),
      .adv_move_hi_next2(adv_move_hi_next2),
      .adv_move_lo(adv_move_lo),
      .feed_init(feed_init),
      .feed_starting(feed_starting),
      .base_hi(base_hi),
      .base_hi_next(base_hi_next),
      .base_lo(base_lo),
      .next_off(next_off),
      .missing(missing),
      .mark_valid(mark_valid),
      .mark_feed(mark_feed),
      .mark_index(mark_index),
      .slide_mask(slide_mask),
      .ahead_mask(ahead_mask)
  );

  // STORY OPEN ON EACH LANE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_feed        <= '0;
      frame_seq         <= '0;
      frame_provisional <= '0;
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        if (hdr_valid[l]) begin
          frame_feed[l]        <= hdr_feed[l];
          frame_seq[l]         <= hdr_seq[l];
          frame_provisional[l] <= win_prov[l];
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
      run_far = {1'b0, lo_t'(hdr_seq[l][LO_W-1:0] - hdr_seq[1-l][LO_W-1:0] - lo_t'(1))};
      behind_other = ahead_win[0] && ahead_win[1] && hdr_feed[0] == hdr_feed[1] && later[l];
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

  a_later_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_feed[0] == hdr_feed[1] |-> later[1] == (offset[1] > offset[0]) &&
      later[0] == (offset[0] > offset[1]))
  else $error("wt_arb_seq: lane order on one feed differs from the offsets");

  // A tie that lane B would take in the window is taken by lane A
  a_tie_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    tie && known[1] && !prov_hit[1] && entry_missing[1] && in_window[1] |-> win_window[0])
  else $error("wt_arb_seq: tie in the window not taken by lane A");

  for (genvar g = 0; g < WT_FEEDS; g++) begin : g_feed_assert
    a_provisional_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(prov_state[2*g] != PROV_FREE && prov_state[2*g+1] != PROV_FREE &&
        prov_seq[2*g] == prov_seq[2*g+1]))
    else $error("wt_arb_seq: feed %0d holds one sequence in two provisional entries", g);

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
