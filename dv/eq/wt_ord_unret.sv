// Stand-in for the verdict side of the order unit, whose pins go to a box.
module wt_ord_unret
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter type story_t   = wt_story_rec_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type decide_t  = wt_decide_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  story_t        [WT_LANES-1:0] story,
    input  verdict_t      [WT_LANES-1:0] verdict,
    input  wt_stamp_t                    cycle,
    input  logic                         complete_valid,
    input  wt_ord_entry_t                complete_entry,
    output decide_t       [WT_LANES-1:0] decide,
    output logic          [WT_LANES-1:0] event_valid,
    output wt_event_t     [WT_LANES-1:0] event_rec,
    output logic          [WT_LANES-1:0] lost
);

  // BOXES
  if (type(story_t) != type(wt_story_rec_t) ||
      type(verdict_t) != type(wt_verdict_t) ||
      type(decide_t) != type(wt_decide_t)) begin : g_parameters
    $error("wt_ord_unret: no box for these parameters");
  end

  wt_ord_unret_box u_box (
      .clk(clk),
      .rst_n(rst_n),
      .story(story),
      .verdict(verdict),
      .cycle(cycle),
      .complete_valid(complete_valid),
      .complete_entry(complete_entry),
      .decide(decide),
      .event_valid(event_valid),
      .event_rec(event_rec),
      .lost(lost)
  );

endmodule
