// Gap and revert records of the arbiter, from the run lengths worked out at each decision.
module wt_arb_gap
  import wt_pkg::*;
#(
    parameter type event_t = wt_event_req_t,
    localparam int unsigned WINDOW = 64,
    localparam int unsigned OFF_W = $clog2(WINDOW) + 1,  // run length, 1 to 64
    localparam int unsigned HALF_W = WT_SEQ_W / 2
) (
    input  logic                                   clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  wt_stamp_t                              cycle,
    input  logic      [WT_LANES-1:0]               gap_valid,               // header won with a run
    input  logic      [WT_LANES-1:0][   OFF_W-1:0] gap_length,
    input  wt_feed_t  [WT_LANES-1:0]               hdr_feed,
    input  logic      [WT_LANES-1:0][WT_SEQ_W-1:0] hdr_seq,
    input  wt_story_t [WT_LANES-1:0]               win_story,
    input  logic                                   run_valid,               // placement with a run
    input  logic                                   run_lane,
    input  wt_feed_t                               run_feed,
    input  wt_story_t                              run_story,
    input  logic      [WT_SEQ_W-1:0]               run_first,
    input  logic      [WT_SEQ_W-1:0]               run_end,
    input  logic      [WT_LANES-1:0]               revert_valid,
    input  logic      [WT_LANES-1:0]               revert_line,
    input  wt_feed_t  [WT_LANES-1:0]               revert_feed,
    input  wt_story_t [WT_LANES-1:0]               revert_story,
    input  logic      [WT_LANES-1:0][WT_SEQ_W-1:0] revert_seq,
    output event_t                                 gap_event   [WT_LANES],
    output event_t                                 move_event,
    output event_t                                 revert_event[WT_LANES]
);

  typedef logic [OFF_W-1:0] off_t;

  // HEADER RUNS
  // The first sequence is the winner's minus the run, one 32-bit half a cycle.
  logic      [WT_LANES-1:0]               header_valid;
  wt_feed_t  [WT_LANES-1:0]               header_feed;
  wt_story_t [WT_LANES-1:0]               header_story;
  wt_stamp_t                              header_cycle;
  logic      [WT_LANES-1:0][WT_SEQ_W-1:0] header_end;
  off_t      [WT_LANES-1:0]               header_length;

  logic      [WT_LANES-1:0]               half_valid;
  wt_feed_t  [WT_LANES-1:0]               half_feed;
  wt_story_t [WT_LANES-1:0]               half_story;
  wt_stamp_t                              half_cycle;
  off_t      [WT_LANES-1:0]               half_length;
  logic      [WT_LANES-1:0][  HALF_W-1:0] half_end_hi;
  logic      [WT_LANES-1:0][    HALF_W:0] half_first_lo;  // with the borrow on top

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid  <= '0;
      header_feed   <= '0;
      header_story  <= '0;
      header_cycle  <= '0;
      header_end    <= '0;
      header_length <= '0;
      half_valid    <= '0;
      half_feed     <= '0;
      half_story    <= '0;
      half_cycle    <= '0;
      half_length   <= '0;
      half_end_hi   <= '0;
      half_first_lo <= '0;
    end else begin
      header_valid  <= gap_valid;
      header_feed   <= hdr_feed;
      header_story  <= win_story;
      header_cycle  <= cycle;
      header_end    <= hdr_seq;
      header_length <= gap_length;
      half_valid  <= header_valid;
      half_feed   <= header_feed;
      half_story  <= header_story;
      half_cycle  <= header_cycle;
      half_length <= header_length;
      for (int l = 0; l < WT_LANES; l++) begin
        half_end_hi[l]   <= header_end[l][WT_SEQ_W-1:HALF_W];
        half_first_lo[l] <= {1'b0, header_end[l][HALF_W-1:0]} - (HALF_W + 1)'(header_length[l]);
      end
    end
  end

  // PLACEMENT RUNS
  wt_arb_run #(
      .event_t(event_t)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .run_valid(run_valid),
      .run_lane(run_lane),
      .run_feed(run_feed),
      .run_story(run_story),
      .run_cycle(cycle),
      .run_first(run_first),
      .run_end(run_end),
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
        revert_event[l].valid <= revert_valid[l];
        revert_event[l].event_rec.kind <= WT_EV_REVERT;
        revert_event[l].event_rec.lane <= revert_line[l];
        revert_event[l].event_rec.feed <= revert_feed[l];
        revert_event[l].event_rec.story <= revert_story[l];
        revert_event[l].event_rec.cycle <= cycle;
        revert_event[l].event_rec.seq <= revert_seq[l];
        revert_event[l].event_rec.story_id <= WT_SID_W'(1);
      end
    end
  end

  // ASSERTIONS
  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    a_run_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      gap_valid[l] |-> gap_length[l] != '0 && 32'(gap_length[l]) <= WINDOW)
    else $error("wt_arb_gap: lane %0d run of %0d sequences", l, gap_length[l]);
  end

endmodule
