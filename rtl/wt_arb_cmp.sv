// Header compares of the arbiter, every header against the window of every feed.
module wt_arb_cmp
  import wt_pkg::*;
#(
    parameter  int unsigned PAST   = 48,
    localparam int unsigned WINDOW = 64,
    localparam int unsigned LO_W   = $clog2(WINDOW),
    localparam int unsigned HI_W   = WT_SEQ_W - LO_W,
    localparam int unsigned PROVS  = WT_FEEDS * WT_LANES
) (
    input logic [WT_LANES-1:0][WT_SEQ_W-1:0] hdr_seq,
    input logic [WT_FEEDS-1:0][HI_W-1:0] base_hi,
    input logic [WT_FEEDS-1:0][HI_W-1:0] base_hi_next,
    input logic [WT_FEEDS-1:0][LO_W-1:0] base_lo,
    input logic [WT_FEEDS-1:0][WINDOW-1:0] missing,  // entry states before the marks
    input logic [WT_LANES-1:0] mark_valid,
    input wt_feed_t [WT_LANES-1:0] mark_feed,
    input logic [WT_LANES-1:0][LO_W-1:0] mark_index,
    input logic [WT_FEEDS-1:0][WINDOW-1:0] slide_mask,
    input logic [WT_FEEDS-1:0][WINDOW-1:0] ahead_mask,
    input logic [PROVS-1:0] prov_held,
    input logic [WT_SEQ_W-1:0] prov_seq[PROVS],
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_in_window,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_above,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_missing,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_prov_hit,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_start_hit,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_carry,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_ahead,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_slide,  // offset at or past PAST
    output logic [WT_LANES-1:0][WT_FEEDS-1:0] feed_below,  // low part below the low base
    output logic [WT_LANES-1:0][WT_FEEDS-1:0][LO_W-1:0] feed_offset,
    output logic [WT_LANES-1:0][WT_FEEDS-1:0][LO_W-1:0] feed_shift  // offset + 1 - PAST
);

  typedef logic [HI_W-1:0] hi_t;
  typedef logic [LO_W-1:0] lo_t;

  // Upper part compare as a tree of pairs
  // The tree is written out because synthesis of the whole design built the plain operator as a
  // ripple chain from the header field.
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

  // ENTRY STATES
  // Marks of the last decision are forwarded and a pending slide clears the entry. Both come
  // from registers, so they are applied to every entry and a header only indexes the result.
  logic [WT_FEEDS-1:0][WINDOW-1:0] open;

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      for (int i = 0; i < WINDOW; i++) begin
        open[g][i] = missing[g][i];
        for (int m = 0; m < WT_LANES; m++) begin
          if (mark_valid[m] && mark_feed[m] == wt_feed_t'(g) && mark_index[m] == lo_t'(i)) begin
            open[g][i] = 1'b0;
          end
        end
        if (slide_mask[g][i]) begin
          open[g][i] = 1'b1;
        end
      end
    end
  end

  // LOW BASE LOOKUPS
  // Compares of the low part against the low base are worked out for every entry from the
  // base register, so a header only indexes them and no compare follows its subtract.
  logic [WT_FEEDS-1:0][WINDOW-1:0] slide_at;
  logic [WT_FEEDS-1:0][WINDOW-1:0] below_at;
  logic [WT_FEEDS-1:0][WINDOW-1:0] carry_at;

  always_comb begin
    for (int g = 0; g < WT_FEEDS; g++) begin
      for (int i = 0; i < WINDOW; i++) begin
        slide_at[g][i] = lo_t'(lo_t'(i) - base_lo[g]) >= lo_t'(PAST);
        below_at[g][i] = lo_t'(i) < base_lo[g];
        // A slide to this entry wraps the low base if the new low base is below the old one
        carry_at[g][i] = lo_t'(lo_t'(i) + lo_t'(1) - lo_t'(PAST)) < base_lo[g];
      end
    end
  end

  // COMPARES
  // Each header is compared against every feed and the feed field picks the results late, so
  // the feed does not steer the wide base registers.
  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      hi_t seq_hi;
      lo_t seq_lo;
      seq_hi = hdr_seq[l][WT_SEQ_W-1:LO_W];
      seq_lo = hdr_seq[l][LO_W-1:0];
      for (int g = 0; g < WT_FEEDS; g++) begin
        feed_below[l][g] = below_at[g][seq_lo];
        feed_in_window[l][g] = (seq_hi == base_hi[g] && !feed_below[l][g]) ||
            (seq_hi == base_hi_next[g] && feed_below[l][g]);
        feed_start_hit[l][g] = hdr_seq[l] == {base_hi[g], base_lo[g]};
        feed_above[l][g] = greater(seq_hi, base_hi[g]);
        feed_offset[l][g] = seq_lo - base_lo[g];
        feed_shift[l][g] = lo_t'(seq_lo + lo_t'(1) - lo_t'(PAST)) - base_lo[g];
        feed_ahead[l][g] = ahead_mask[g][seq_lo];
        feed_slide[l][g] = slide_at[g][seq_lo];
        feed_carry[l][g] = carry_at[g][seq_lo];
        feed_missing[l][g] = open[g][seq_lo];

        feed_prov_hit[l][g] = 1'b0;
        for (int m = 0; m < WT_LANES; m++) begin
          if (prov_held[g*WT_LANES+m] && prov_seq[g*WT_LANES+m] == hdr_seq[l]) begin
            feed_prov_hit[l][g] = 1'b1;
          end
        end
      end
    end
  end

endmodule
