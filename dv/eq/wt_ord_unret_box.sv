// Pins of the verdict side of the order unit as a box.
module wt_ord_unret_box
  import wt_pkg::*;
  import wt_ord_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  wt_story_rec_t [WT_LANES-1:0] story,
    input  wt_verdict_t   [WT_LANES-1:0] verdict,
    input  wt_stamp_t                    cycle,
    input  logic                         complete_valid,
    input  wt_ord_entry_t                complete_entry,
    output wt_decide_t    [WT_LANES-1:0] decide,
    output logic          [WT_LANES-1:0] event_valid,
    output wt_event_t     [WT_LANES-1:0] event_rec,
    output logic          [WT_LANES-1:0] lost
);
endmodule
