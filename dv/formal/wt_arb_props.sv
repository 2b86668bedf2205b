// Sequence ownership properties of the line arbiter.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the unit, whose own implications the proof front end cannot take. Only the
// header, the end of frame and its verdict are driven, and headline data stays zero.
module wt_arb_taps
  import wt_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic          [WT_LANES-1:0]               hdr,
    input  wt_feed_t      [WT_LANES-1:0]               feed,
    input  logic          [WT_LANES-1:0][WT_SEQ_W-1:0] seq,
    input  logic          [WT_LANES-1:0]               eof,
    input  logic          [WT_LANES-1:0]               fcs_bad,
    input  wt_decide_t    [WT_LANES-1:0]               decide,
    input  wt_stamp_t                                  cycle,
    output wt_story_rec_t [WT_LANES-1:0]               story,
    output wt_verdict_t   [WT_LANES-1:0]               verdict
);

  wt_rx_beat_t [WT_LANES-1:0] rx_beat;

  always_comb begin
    rx_beat = '0;
    for (int lane = 0; lane < WT_LANES; lane++) begin
      rx_beat[lane].hdr = hdr[lane];
      rx_beat[lane].fields.feed = feed[lane];
      rx_beat[lane].fields.seq = seq[lane];
      rx_beat[lane].eof = eof[lane];
      rx_beat[lane].fcs_bad = fcs_bad[lane];
      rx_beat[lane].stamp = cycle;
    end
  end

  wt_arb #(
      .CFG(WT_CFG_FULL)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .rx_beat(rx_beat),
      .cycle(cycle),
      .ver('0),
      .story(story),
      .lane_beat(),
      .verdict(verdict),
      .decide(decide),
      .event_out(),
      .count()
  );

endmodule

`else

// A copy of a (feed, sequence) that won holds it while its frame is in progress and, after
// a good FCS, for good. One won pair is followed at a time: it is taken from a story record
// while tag_pick is high. After a bad FCS the order unit's answer decides: a revert lets the
// sequence win again in story records from the third cycle after the answer, and a close keeps it until a
// later story of its feed wins on its line. That story may replace a closed provisional entry,
// after which the sequence is no longer protected (a known limit of the specification), so
// the pair is let go then for every closed story. The same and adjacent cycle checks cover
// every pair.
module wt_arb_props
  import wt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input wt_story_rec_t [WT_LANES-1:0] story,
    input wt_verdict_t   [WT_LANES-1:0] verdict,
    input wt_decide_t    [WT_LANES-1:0] decide,
    input logic                         tag_pick
);

  localparam int unsigned REVERT_SEEN = 3;  // answer to the first story record that sees it

  // FOLLOWED PAIR
  logic tag_held;
  logic tag_received;
  logic tag_failed;  // bad FCS, answer not yet in
  logic tag_closed;
  logic [1:0] tag_revert;  // cycles until a revert is seen
  wt_feed_t tag_feed;
  logic [WT_SEQ_W-1:0] tag_seq;
  wt_story_t tag_story;
  logic tag_lane;
  logic [WT_LANES-1:0] tag_won;
  logic [WT_LANES-1:0] tag_verdict;
  logic tag_answer;
  logic tag_replaced;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_match
    assign tag_won[lane] = tag_held && story[lane].valid && story[lane].feed == tag_feed &&
        story[lane].seq == tag_seq;
    assign tag_verdict[lane] = tag_held && !tag_received && !tag_failed && !tag_closed &&
        verdict[lane].valid && verdict[lane].lane == tag_lane && verdict[lane].story == tag_story;
  end

  assign tag_answer   = tag_failed && decide[tag_lane].valid && decide[tag_lane].story == tag_story;
  assign tag_replaced = tag_closed && story[tag_lane].valid && story[tag_lane].feed == tag_feed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_held <= 1'b0;
      tag_received <= 1'b0;
      tag_failed <= 1'b0;
      tag_closed <= 1'b0;
      tag_revert <= '0;
      tag_feed <= '0;
      tag_seq <= '0;
      tag_story <= '0;
      tag_lane <= 1'b0;
    end else if (tag_held) begin
      for (int lane = 0; lane < WT_LANES; lane++) begin
        if (tag_verdict[lane]) begin
          tag_received <= !verdict[lane].fcs_bad;
          tag_failed   <= verdict[lane].fcs_bad;
        end
      end
      if (tag_answer) begin
        tag_failed <= 1'b0;
        tag_closed <= decide[tag_lane].close;
        tag_revert <= decide[tag_lane].close ? 2'd0 : 2'(REVERT_SEEN - 1);
      end
      if (tag_revert == 2'd1 || tag_replaced) begin
        tag_held   <= 1'b0;
        tag_closed <= 1'b0;
      end
      if (tag_revert != '0) begin
        tag_revert <= tag_revert - 1'b1;
      end
    end else if (tag_pick) begin
      for (int lane = WT_LANES - 1; lane >= 0; lane--) begin
        if (story[lane].valid) begin
          tag_held <= 1'b1;
          tag_received <= 1'b0;
          tag_failed <= 1'b0;
          tag_closed <= 1'b0;
          tag_revert <= '0;
          tag_feed <= story[lane].feed;
          tag_seq <= story[lane].seq;
          tag_story <= story[lane].story;
          tag_lane <= 1'(lane);
        end
      end
    end
  end

  // RECENT WINNERS
  logic [WT_LANES-1:0] won_valid;
  wt_feed_t [WT_LANES-1:0] won_feed;
  logic [WT_LANES-1:0][WT_SEQ_W-1:0] won_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      won_valid <= '0;
      won_feed  <= '0;
      won_seq   <= '0;
    end else begin
      for (int lane = 0; lane < WT_LANES; lane++) begin
        won_valid[lane] <= story[lane].valid;
        won_feed[lane]  <= story[lane].feed;
        won_seq[lane]   <= story[lane].seq;
      end
    end
  end

  // ASSERTIONS
  // Each property is one expression under its clock, so the proof and the simulator
  // read the same text.
  a_held_not_won :
  assert property (@(posedge clk) disable iff (!rst_n) tag_won == '0)
  else $error("wt_arb_props: a sequence in progress or received won again");

  a_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(story[0].valid && story[1].valid && story[0].feed == story[1].feed &&
      story[0].seq == story[1].seq))
  else $error("wt_arb_props: both lanes won one sequence in one cycle");

  for (genvar a = 0; a < WT_LANES; a++) begin : g_adjacent
    for (genvar b = 0; b < WT_LANES; b++) begin : g_other
      a_adjacent :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(story[b].valid && won_valid[a] && story[b].feed == won_feed[a] &&
          story[b].seq == won_seq[a]))
      else $error("wt_arb_props: one sequence won in adjacent cycles");
    end
  end

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
module wt_arb_formal
  import wt_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic     [WT_LANES-1:0]               hdr,
    input wt_feed_t [WT_LANES-1:0]               feed,
    input logic     [WT_LANES-1:0][WT_SEQ_W-1:0] seq,
    input logic     [WT_LANES-1:0]               eof,
    input logic     [WT_LANES-1:0]               fcs_bad,
    input logic     [WT_LANES-1:0]               close,
    input logic                                  tag_pick
);

  localparam int unsigned SEQ_BITS = 8;  // sequences 0 to 255, four upper bases
  localparam int unsigned VERDICT_GAP = 3;  // end of frame to the line's next header

  wt_story_rec_t [WT_LANES-1:0] story;
  wt_verdict_t   [WT_LANES-1:0] verdict;
  wt_verdict_t   [WT_LANES-1:0] verdict_last;
  wt_decide_t    [WT_LANES-1:0] decide;

  // The order unit answers every verdict in the next cycle, with revert or close free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_last <= '0;
    end else begin
      verdict_last <= verdict;
    end
  end

  always_comb begin
    for (int lane = 0; lane < WT_LANES; lane++) begin
      decide[lane].valid = verdict_last[lane].valid;
      decide[lane].story = verdict_last[lane].story;
      decide[lane].close = close[lane];
    end
  end

  wt_arb_taps u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .hdr(hdr),
      .feed(feed),
      .seq(seq),
      .eof(eof),
      .fcs_bad(fcs_bad),
      .decide(decide),
      .cycle('0),
      .story(story),
      .verdict(verdict)
  );

  wt_arb_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .story(story),
      .verdict(verdict),
      .decide(decide),
      .tag_pick(tag_pick)
  );

  // ENVIRONMENT
  // Every run starts in reset and stays out of it after. Each line carries one frame at a
  // time, a header then its end, and the next header comes VERDICT_GAP cycles after the end
  // at the earliest. The FCS verdict of every frame is free.
  logic started = 1'b0;
  logic [WT_LANES-1:0] frame_open;
  logic [WT_LANES-1:0][1:0] since_end;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= '0;
      since_end  <= '1;
    end else begin
      for (int lane = 0; lane < WT_LANES; lane++) begin
        if (hdr[lane]) begin
          frame_open[lane] <= 1'b1;
        end else if (eof[lane]) begin
          frame_open[lane] <= 1'b0;
        end
        if (eof[lane]) begin
          since_end[lane] <= '0;
        end else if (since_end[lane] != '1) begin
          since_end[lane] <= since_end[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (rst_n == started);
    for (int lane = 0; lane < WT_LANES; lane++) begin
      assume (seq[lane][WT_SEQ_W-1:SEQ_BITS] == '0);
      assume (!(hdr[lane] && eof[lane]));
      if (hdr[lane]) begin
        assume (!frame_open[lane]);
        assume (32'(since_end[lane]) + 1 >= VERDICT_GAP);
      end
      if (eof[lane]) begin
        assume (frame_open[lane]);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && story[0].valid && story[1].valid && story[0].feed == story[1].feed);
    cover (rst_n && u_props.tag_received);
    cover (rst_n && u_props.tag_revert == 2'd1);
    cover (rst_n && u_props.tag_replaced);
  end

endmodule

`else

// SIMULATION BINDING
bind wt_arb wt_arb_props u_props (
    .clk(clk),
    .rst_n(rst_n),
    .story(story),
    .verdict(verdict),
    .decide(decide),
    .tag_pick(1'b1)
);

`endif

`endif
