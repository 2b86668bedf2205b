// Story slots of the arbiter: each verdict waits in the slot of its story for the order unit.
module wt_arb_slots
  import wt_pkg::*;
(
    input logic clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [WT_LANES-1:0] verdict_valid,
    input wt_story_t [WT_LANES-1:0] verdict_story,
    input logic [WT_LANES-1:0] verdict_fcs_bad,
    input wt_feed_t [WT_LANES-1:0] frame_feed,  // story open on the lane
    input logic [WT_LANES-1:0][WT_SEQ_W-1:0] frame_seq,
    input logic [WT_LANES-1:0] frame_provisional,
    input logic [WT_LANES-1:0] decide_valid,
    input wt_story_t [WT_LANES-1:0] decide_story,
    output logic [WT_LANES-1:0] decide_match,  // answer to a waiting verdict
    output logic [WT_LANES-1:0] slot_fcs_bad,
    output wt_story_t [WT_LANES-1:0] slot_story,
    output wt_feed_t [WT_LANES-1:0] slot_feed,
    output logic [WT_LANES-1:0][WT_SEQ_W-1:0] slot_seq,
    output logic [WT_LANES-1:0] slot_provisional,
    output logic [WT_LANES-1:0] slot_line
);

  localparam int unsigned SLOTS = 2 ** WT_SLOT_W;

  typedef logic [WT_SLOT_W-1:0] slot_index_t;

  typedef struct packed {
    logic outstanding;
    logic fcs_bad;
    wt_story_t story;
    wt_feed_t feed;
    logic [WT_SEQ_W-1:0] seq;
    logic provisional;
    logic line;
  } slot_t;

  // SLOTS
  // A verdict is for the story open on its lane, and its slot record is written then, because
  // a long frame can outlive sixteen story numbers of the other lane. The order unit answers a
  // verdict on the port of its lane, so each lane has slots of its own. Verdicts of both lanes
  // that come together or a cycle apart can then never meet in one slot, whatever their
  // story numbers.
  slot_t slot[WT_LANES][SLOTS];
  slot_t [WT_LANES-1:0] read;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      read[l] = slot[l][slot_index_t'(decide_story[l])];
      decide_match[l] = decide_valid[l] && read[l].outstanding && read[l].story == decide_story[l];
      slot_fcs_bad[l] = read[l].fcs_bad;
      slot_story[l] = read[l].story;
      slot_feed[l] = read[l].feed;
      slot_seq[l] = read[l].seq;
      slot_provisional[l] = read[l].provisional;
      slot_line[l] = read[l].line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < WT_LANES; l++) begin
        for (int k = 0; k < SLOTS; k++) begin
          slot[l][k] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        if (decide_match[l]) begin
          slot[l][slot_index_t'(decide_story[l])].outstanding <= 1'b0;
        end
      end
      for (int l = 0; l < WT_LANES; l++) begin
        if (verdict_valid[l]) begin
          slot[l][slot_index_t'(verdict_story[l])] <= '{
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

  // ASSERTIONS
  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    a_decide_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) decide_valid[l] |-> decide_match[l])
    else $error("wt_arb_slots: decide on port %0d without an outstanding verdict", l);
  end

  a_two_decides_one_story :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid[0] && decide_valid[1] |-> decide_story[0] != decide_story[1])
  else $error("wt_arb_slots: two decides for one story");

endmodule
