// Placement of provisional entries with a good FCS into the window of their feed.
module wt_arb_place
  import wt_pkg::*;
#(
    parameter  int unsigned PAST   = 48,
    localparam int unsigned WINDOW = 64,
    localparam int unsigned LO_W   = $clog2(WINDOW),
    localparam int unsigned HI_W   = WT_SEQ_W - LO_W,
    localparam int unsigned OFF_W  = LO_W + 1,
    localparam int unsigned PROVS  = WT_FEEDS * WT_LANES,
    localparam int unsigned PROV_W = $clog2(PROVS),
    localparam int unsigned HALF_W = HI_W / 2,
    localparam int unsigned TOP_W  = HI_W - HALF_W
) (
    input logic clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [WT_LANES-1:0] hdr_valid,
    input wt_feed_t [WT_LANES-1:0] hdr_feed,
    input logic [PROVS-1:0] prov_good,
    input logic [WT_SEQ_W-1:0] prov_seq[PROVS],
    input logic [WT_FEEDS-1:0][HI_W-1:0] base_hi,
    input logic [WT_FEEDS-1:0][HI_W-1:0] base_hi_next,
    input logic [WT_FEEDS-1:0][LO_W-1:0] base_lo,
    input logic [WT_FEEDS-1:0][OFF_W-1:0] next_off,
    output logic adv_apply,  // entry placed this cycle
    output logic [PROV_W-1:0] adv_entry,
    output wt_feed_t adv_feed,
    output logic [WT_SEQ_W-1:0] adv_seq,
    output logic adv_inside,  // inside the window: becomes received
    output logic [LO_W-1:0] adv_offset,
    output logic adv_ahead,  // inside and at or past next expected
    output logic adv_move,  // above the window: the window moves to it
    output logic [OFF_W-1:0] move_distance,  // entries a move clears
    output logic [HI_W-1:0] adv_move_hi,  // base after a move, seq + 1 - PAST
    output logic [HI_W-1:0] adv_move_hi_next,
    output logic [HI_W-1:0] adv_move_hi_next2,
    output logic [LO_W-1:0] adv_move_lo
);

  typedef logic [HI_W-1:0] hi_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [OFF_W-1:0] off_t;
  typedef logic [WT_SEQ_W-1:0] seq_t;
  typedef logic [PROV_W-1:0] prov_index_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [TOP_W-1:0] top_t;

  // Upper part compare, a tree of pairs as in the header compares
  function automatic logic greater(input hi_t value, input hi_t base);
    hi_t above;
    hi_t same;
    above = value & ~base;
    same  = ~(value ^ base);
    for (int span = 1; span < HI_W; span = span * 2) begin
      for (int i = 0; i + span < HI_W; i = i + 2 * span) begin
        above[i] = above[i+span] | (same[i+span] & above[i]);
        same[i]  = same[i+span] & same[i];
      end
    end
    return above[0];
  endfunction

  // EXAMINE AND APPLY
  // A provisional entry with a good FCS is placed while no header of its feed is decided in
  // the cycle it is examined or the cycle it is applied, so the base cannot move in between.
  logic adv_valid;
  logic adv_above;
  logic adv_quiet;
  logic [WT_FEEDS-1:0] quiet;
  logic any_good;
  prov_index_t pick;
  wt_feed_t pick_feed;
  logic pick_inside;
  logic pick_above;
  seq_t pick_seq;
  off_t pick_distance;

  // Base of a move to each provisional entry, one cycle behind its sequence. An entry turns
  // good at the earliest in the cycle after its sequence is written, so the pick never sees
  // a stale value, and the pick path carries no increment.
  // The upper part minus one, plus one and plus two are registered as two halves and the carry
  // of the lower half, so no add spans the upper part in one cycle. Synthesis had rebuilt the
  // prefix-AND increment of the whole part as a ripple chain that missed the clock.
  hi_t prov_move_hi[PROVS];
  hi_t prov_move_hi_next[PROVS];
  hi_t prov_move_hi_next2[PROVS];
  lo_t prov_move_lo[PROVS];
  logic [PROVS-1:0] move_below;  // the new base is below the sequence's upper part
  half_t half_minus[PROVS];
  half_t half_plus[PROVS];
  half_t half_plus2[PROVS];
  logic [PROVS-1:0] half_borrow;
  logic [PROVS-1:0] half_carry;
  logic [PROVS-1:0] half_carry2;
  top_t top_minus[PROVS];
  top_t top_plus[PROVS];

  always_comb begin
    for (int p = 0; p < PROVS; p++) begin
      hi_t  same;
      hi_t  minus;
      hi_t  plus;
      hi_t  plus2;
      top_t top;
      same  = prov_seq[p][WT_SEQ_W-1:LO_W];
      top   = same[HI_W-1:HALF_W];
      minus = {half_borrow[p] ? top_minus[p] : top, half_minus[p]};
      plus  = {half_carry[p] ? top_plus[p] : top, half_plus[p]};
      plus2 = {half_carry2[p] ? top_plus[p] : top, half_plus2[p]};
      if (move_below[p]) begin
        prov_move_hi[p]       = minus;
        prov_move_hi_next[p]  = same;
        prov_move_hi_next2[p] = plus;
      end else begin
        prov_move_hi[p]       = same;
        prov_move_hi_next[p]  = plus;
        prov_move_hi_next2[p] = plus2;
      end
    end
  end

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
      if (prov_good[p]) begin
        any_good = 1'b1;
        pick = prov_index_t'(p);
      end
    end
    pick_feed = pick[PROV_W-1:1];
    pick_seq = prov_seq[pick];
    pick_inside = (pick_seq[WT_SEQ_W-1:LO_W] == base_hi[pick_feed] &&
        pick_seq[LO_W-1:0] >= base_lo[pick_feed]) ||
        (pick_seq[WT_SEQ_W-1:LO_W] == base_hi_next[pick_feed] &&
        pick_seq[LO_W-1:0] < base_lo[pick_feed]);
    pick_above = !pick_inside && greater(pick_seq[WT_SEQ_W-1:LO_W], base_hi[pick_feed]);

    adv_feed = adv_entry[PROV_W-1:1];
    adv_seq = prov_seq[adv_entry];
    adv_apply = adv_valid && adv_quiet && quiet[adv_feed];
    adv_offset = adv_seq[LO_W-1:0] - base_lo[adv_feed];
    adv_ahead = adv_apply && adv_inside && {1'b0, adv_offset} >= next_off[adv_feed];
    adv_move = adv_apply && adv_above;

  end

  // Entries a move clears, worked out when the entry is examined against the same window
  always_comb begin
    if ((prov_move_hi[pick] == base_hi[pick_feed]) ||
        (prov_move_hi[pick] == base_hi_next[pick_feed] && prov_move_lo[pick] < base_lo[pick_feed]))
        begin
      pick_distance = {1'b0, prov_move_lo[pick] - base_lo[pick_feed]};
    end else begin
      pick_distance = off_t'(WINDOW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_valid         <= 1'b0;
      adv_entry         <= '0;
      adv_inside        <= 1'b0;
      adv_above         <= 1'b0;
      adv_quiet         <= 1'b0;
      adv_move_hi       <= '0;
      adv_move_hi_next  <= '0;
      adv_move_hi_next2 <= '0;
      adv_move_lo       <= '0;
      move_distance     <= '0;
    end else if (adv_apply) begin
      adv_valid <= 1'b0;
    end else begin
      adv_valid <= any_good;
      adv_entry <= pick;
      adv_inside <= pick_inside;
      adv_above <= pick_above;
      adv_quiet <= quiet[pick_feed];
      adv_move_lo <= prov_move_lo[pick];
      adv_move_hi <= prov_move_hi[pick];
      adv_move_hi_next <= prov_move_hi_next[pick];
      adv_move_hi_next2 <= prov_move_hi_next2[pick];
      move_distance <= pick_distance;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_below  <= '0;
      half_borrow <= '0;
      half_carry  <= '0;
      half_carry2 <= '0;
      for (int p = 0; p < PROVS; p++) begin
        prov_move_lo[p] <= '0;
        half_minus[p]   <= '0;
        half_plus[p]    <= '0;
        half_plus2[p]   <= '0;
        top_minus[p]    <= '0;
        top_plus[p]     <= '0;
      end
    end else begin
      for (int p = 0; p < PROVS; p++) begin
        half_t half;
        top_t  top;
        half = prov_seq[p][LO_W+HALF_W-1:LO_W];
        top  = prov_seq[p][WT_SEQ_W-1:LO_W+HALF_W];
        prov_move_lo[p] <= prov_seq[p][LO_W-1:0] - lo_t'(PAST - 1);
        move_below[p] <= prov_seq[p][LO_W-1:0] < lo_t'(PAST - 1);
        half_minus[p] <= half - half_t'(1);
        half_plus[p] <= half + half_t'(1);
        half_plus2[p] <= half + half_t'(2);
        half_borrow[p] <= half == '0;
        half_carry[p] <= &half;
        half_carry2[p] <= &half[HALF_W-1:1];
        top_minus[p] <= top - top_t'(1);
        top_plus[p] <= top + top_t'(1);
      end
    end
  end

  // ASSERTIONS
  for (genvar p = 0; p < PROVS; p++) begin : g_prov_assert
    a_move_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      prov_good[p] |-> {prov_move_hi[p], prov_move_lo[p]} == prov_seq[p] - seq_t'(PAST) + seq_t'(1))
    else $error("wt_arb_place: provisional entry %0d good in the cycle its sequence changed", p);
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(adv_ahead && adv_move))
  else $error("wt_arb_place: entry both inside and above the window");

endmodule
