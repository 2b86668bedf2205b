// Gap run of the arbiter as an event record, its length counted over two 32-bit subtracts.
module wt_arb_run
  import wt_pkg::*;
#(
    parameter type event_t = wt_event_req_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run_valid,
    input  logic                     run_lane,
    input  wt_feed_t                 run_feed,
    input  wt_story_t                run_story,
    input  wt_stamp_t                run_cycle,
    input  logic      [WT_SEQ_W-1:0] run_first,  // first missing sequence
    input  logic      [WT_SEQ_W-1:0] run_end,    // first sequence after the run
    output event_t                   gap_event
);

  localparam int unsigned HALF_W = WT_SEQ_W / 2;

  // INPUT STAGE
  logic                     in_valid;
  logic                     in_lane;
  wt_feed_t                 in_feed;
  wt_story_t                in_story;
  wt_stamp_t                in_cycle;
  logic      [WT_SEQ_W-1:0] in_first;
  logic      [WT_SEQ_W-1:0] in_end;

  // LOW HALF
  logic                     half_valid;
  logic                     half_lane;
  wt_feed_t                 half_feed;
  wt_story_t                half_story;
  wt_stamp_t                half_cycle;
  logic      [WT_SEQ_W-1:0] half_first;
  logic      [  HALF_W-1:0] half_end_hi;
  logic      [    HALF_W:0] half_count_lo;  // with the borrow on top

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid      <= 1'b0;
      in_lane       <= 1'b0;
      in_feed       <= '0;
      in_story      <= '0;
      in_cycle      <= '0;
      in_first      <= '0;
      in_end        <= '0;
      half_valid    <= 1'b0;
      half_lane     <= 1'b0;
      half_feed     <= '0;
      half_story    <= '0;
      half_cycle    <= '0;
      half_first    <= '0;
      half_end_hi   <= '0;
      half_count_lo <= '0;
      gap_event     <= '0;
    end else begin
      in_valid <= run_valid;
      in_lane <= run_lane;
      in_feed <= run_feed;
      in_story <= run_story;
      in_cycle <= run_cycle;
      in_first <= run_first;
      in_end <= run_end;

      half_valid <= in_valid;
      half_lane <= in_lane;
      half_feed <= in_feed;
      half_story <= in_story;
      half_cycle <= in_cycle;
      half_first <= in_first;
      half_end_hi <= in_end[WT_SEQ_W-1:HALF_W];
      half_count_lo <= {1'b0, in_end[HALF_W-1:0]} - {1'b0, in_first[HALF_W-1:0]};

      gap_event <= '0;
      gap_event.valid <= half_valid;
      gap_event.event_rec.kind <= WT_EV_GAP;
      gap_event.event_rec.lane <= half_lane;
      gap_event.event_rec.feed <= half_feed;
      gap_event.event_rec.story <= half_story;
      gap_event.event_rec.cycle <= half_cycle;
      gap_event.event_rec.seq <= half_first;
      gap_event.event_rec.story_id <= {
        half_end_hi - half_first[WT_SEQ_W-1:HALF_W] - HALF_W'(half_count_lo[HALF_W]),
        half_count_lo[HALF_W-1:0]
      };
    end
  end

endmodule
