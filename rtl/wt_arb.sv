// A/B line arbitration that passes the first copy of each feed sequence to its lane.
module wt_arb
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type rx_beat_t = wt_rx_beat_t,
    parameter type story_rec_t = wt_story_rec_t,
    parameter type lane_beat_t = wt_lane_beat_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type decide_t = wt_decide_t,
    parameter type event_t = wt_event_req_t
) (
    input  logic                              clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  rx_beat_t   [   WT_LANES-1:0]      rx_beat,
    input  wt_stamp_t                         cycle,
    input  wt_ver_t                           ver,
    output story_rec_t [   WT_LANES-1:0]      story,
    output lane_beat_t [   WT_LANES-1:0]      lane_beat,
    output verdict_t   [   WT_LANES-1:0]      verdict,
    input  decide_t    [   WT_LANES-1:0]      decide,
    output event_t                            event_out,
    output logic       [WT_COUNTERS-1:0][1:0] count
);

  localparam int unsigned EVENT_SOURCES = 3 * WT_LANES + 1;
  localparam int unsigned EVENT_DEPTH = 8;

  // SEQUENCE STATE
  logic      [WT_LANES-1:0]               hdr_valid;
  wt_feed_t  [WT_LANES-1:0]               hdr_feed;
  logic      [WT_LANES-1:0][WT_SEQ_W-1:0] hdr_seq;
  wt_story_t                              story_next;
  logic      [WT_LANES-1:0]               win;
  wt_story_t [WT_LANES-1:0]               win_story;
  logic      [WT_LANES-1:0]               drop_duplicate;
  logic      [WT_LANES-1:0]               drop_stale;
  logic      [WT_LANES-1:0]               verdict_valid;
  wt_story_t [WT_LANES-1:0]               verdict_story;
  logic      [WT_LANES-1:0]               verdict_fcs_bad;
  logic      [WT_LANES-1:0]               decide_valid;
  wt_story_t [WT_LANES-1:0]               decide_story;
  logic      [WT_LANES-1:0]               decide_close;
  event_t                                 gap_event       [WT_LANES];
  event_t                                 move_event;
  event_t                                 revert_event    [WT_LANES];

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      hdr_valid[l]       = rx_beat[l].hdr;
      hdr_feed[l]        = rx_beat[l].fields.feed;
      hdr_seq[l]         = rx_beat[l].fields.seq;
      verdict_valid[l]   = verdict[l].valid;
      verdict_story[l]   = verdict[l].story;
      verdict_fcs_bad[l] = verdict[l].fcs_bad;
    end
  end

  wt_arb_seq #(
      .CFG(CFG),
      .event_t(event_t)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .hdr_valid(hdr_valid),
      .hdr_feed(hdr_feed),
      .hdr_seq(hdr_seq),
      .story_next(story_next),
      .win(win),
      .win_story(win_story),
      .drop_duplicate(drop_duplicate),
      .drop_stale(drop_stale),
      .verdict_valid(verdict_valid),
      .verdict_story(verdict_story),
      .verdict_fcs_bad(verdict_fcs_bad),
      .decide_valid(decide_valid),
      .decide_story(decide_story),
      .decide_close(decide_close),
      .gap_event(gap_event),
      .move_event(move_event),
      .revert_event(revert_event)
  );

  // STORY NUMBERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      story_next <= '0;
    end else begin
      // The wins select a sum of the register, so they do not ripple through an add
      case (win)
        2'b00:   story_next <= story_next;
        2'b11:   story_next <= story_next + wt_story_t'(2);
        default: story_next <= story_next + wt_story_t'(1);
      endcase
    end
  end

  // LANES
  logic       [WT_LANES-1:0]               frame_open;
  logic       [WT_LANES-1:0]               frame_win;
  wt_story_t  [WT_LANES-1:0]               frame_story;
  logic       [WT_LANES-1:0]               headline_started;
  logic       [WT_LANES-1:0]               headline_done;
  wt_feed_t   [WT_LANES-1:0]               frame_feed;
  logic       [WT_LANES-1:0][WT_SEQ_W-1:0] frame_seq;
  logic       [WT_LANES-1:0][WT_SID_W-1:0] frame_story_id;
  wt_tod_t    [WT_LANES-1:0]               frame_tod;

  logic       [WT_LANES-1:0]               lane_win;
  wt_story_t  [WT_LANES-1:0]               lane_story;
  logic       [WT_LANES-1:0]               headline;
  logic       [WT_LANES-1:0]               headline_end;
  logic       [WT_LANES-1:0]               truncated;
  story_rec_t [WT_LANES-1:0]               story_d;
  lane_beat_t [WT_LANES-1:0]               lane_beat_d;
  verdict_t   [WT_LANES-1:0]               verdict_d;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      lane_win[l] = rx_beat[l].hdr ? win[l] : frame_win[l];
      lane_story[l] = rx_beat[l].hdr ? win_story[l] : frame_story[l];
      truncated[l] = rx_beat[l].eof && rx_beat[l].trunc;
      headline_end[l] = rx_beat[l].hl_end || truncated[l];
      headline[l] = lane_win[l] && (rx_beat[l].hdr || !headline_done[l]) &&
          (rx_beat[l].hl || truncated[l]);

      story_d[l] = '0;
      story_d[l].valid = win[l];
      story_d[l].lane = 1'(l);
      story_d[l].story = win_story[l];
      story_d[l].feed = rx_beat[l].fields.feed;
      story_d[l].category = rx_beat[l].fields.category;
      story_d[l].seq = rx_beat[l].fields.seq;
      story_d[l].story_id = rx_beat[l].fields.story_id;
      story_d[l].hl_length = rx_beat[l].fields.hl_length;
      story_d[l].ver = ver;
      story_d[l].tod_frame = rx_beat[l].tod_frame;

      lane_beat_d[l] = '0;
      lane_beat_d[l].valid = headline[l];
      lane_beat_d[l].start = rx_beat[l].hdr || !headline_started[l];
      lane_beat_d[l].last = headline_end[l];
      lane_beat_d[l].trunc = truncated[l];
      lane_beat_d[l].story = lane_story[l];
      lane_beat_d[l].data = rx_beat[l].data;
      lane_beat_d[l].keep = rx_beat[l].hl ? rx_beat[l].keep : '0;
      lane_beat_d[l].stamp = rx_beat[l].stamp;

      verdict_d[l] = '0;
      verdict_d[l].valid = rx_beat[l].eof && lane_win[l];
      verdict_d[l].lane = 1'(l);
      verdict_d[l].story = lane_story[l];
      verdict_d[l].fcs_bad = rx_beat[l].fcs_bad;
      verdict_d[l].trunc = truncated[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= '0;
      frame_win <= '0;
      frame_story <= '0;
      frame_feed <= '0;
      frame_seq <= '0;
      frame_story_id <= '0;
      frame_tod <= '0;
      headline_started <= '0;
      headline_done <= '0;
      story <= '0;
      lane_beat <= '0;
      verdict <= '0;
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        story[l] <= story_d[l];
        lane_beat[l] <= lane_beat_d[l];
        verdict[l] <= verdict_d[l];

        if (rx_beat[l].hdr) begin
          frame_open[l] <= 1'b1;
          frame_win[l] <= win[l];
          frame_story[l] <= win_story[l];
          frame_feed[l] <= rx_beat[l].fields.feed;
          frame_seq[l] <= rx_beat[l].fields.seq;
          frame_story_id[l] <= rx_beat[l].fields.story_id;
          frame_tod[l] <= rx_beat[l].tod_frame;
          headline_started[l] <= headline[l];
          headline_done[l] <= headline[l] && headline_end[l];
        end else if (headline[l]) begin
          headline_started[l] <= 1'b1;
          headline_done[l] <= headline_end[l];
        end
        if (rx_beat[l].eof) begin
          frame_open[l] <= 1'b0;
          frame_win[l]  <= 1'b0;
        end
      end
    end
  end

  // ANSWERS FROM THE ORDER UNIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid <= '0;
      decide_story <= '0;
      decide_close <= '0;
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        decide_valid[l] <= decide[l].valid;
        decide_story[l] <= decide[l].story;
        decide_close[l] <= decide[l].close;
      end
    end
  end

  // TRUNCATED STORIES
  // The header fields are taken from the header beat when the frame ends on it.
  event_t trunc_event[WT_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < WT_LANES; l++) begin
        trunc_event[l] <= '0;
      end
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        trunc_event[l] <= '0;
        trunc_event[l].valid <= verdict_d[l].valid && truncated[l];
        trunc_event[l].event_rec.kind <= WT_EV_TRUNC;
        trunc_event[l].event_rec.lane <= 1'(l);
        trunc_event[l].event_rec.story <= lane_story[l];
        trunc_event[l].event_rec.cycle <= rx_beat[l].stamp;
        if (rx_beat[l].hdr) begin
          trunc_event[l].event_rec.feed <= rx_beat[l].fields.feed;
          trunc_event[l].event_rec.seq <= rx_beat[l].fields.seq;
          trunc_event[l].event_rec.story_id <= rx_beat[l].fields.story_id;
          trunc_event[l].event_rec.tod_frame <= rx_beat[l].tod_frame;
        end else begin
          trunc_event[l].event_rec.feed <= frame_feed[l];
          trunc_event[l].event_rec.seq <= frame_seq[l];
          trunc_event[l].event_rec.story_id <= frame_story_id[l];
          trunc_event[l].event_rec.tod_frame <= frame_tod[l];
        end
      end
    end
  end

  // EVENTS
  event_t event_push[EVENT_SOURCES];
  logic event_overflow;

  always_comb begin
    for (int l = 0; l < WT_LANES; l++) begin
      event_push[l] = gap_event[l];
      event_push[WT_LANES+1+l] = revert_event[l];
      event_push[2*WT_LANES+1+l] = trunc_event[l];
    end
    event_push[WT_LANES] = move_event;
  end

  wt_arb_events #(
      .SOURCES(EVENT_SOURCES),
      .DEPTH  (EVENT_DEPTH),
      .event_t(event_t)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .push(event_push),
      .event_out(event_out),
      .overflow(event_overflow)
  );

  // COUNTERS
  logic [WT_COUNTERS-1:0][1:0] count_d;

  always_comb begin
    count_d = '0;
    for (int l = 0; l < WT_LANES; l++) begin
      count_d[WT_CNT_STORIES]   = count_d[WT_CNT_STORIES] + 2'(win[l]);
      count_d[WT_CNT_DUPLICATE] = count_d[WT_CNT_DUPLICATE] + 2'(drop_duplicate[l]);
      count_d[WT_CNT_STALE]     = count_d[WT_CNT_STALE] + 2'(drop_stale[l]);
      count_d[WT_CNT_GAP]       = count_d[WT_CNT_GAP] + 2'(gap_event[l].valid);
      count_d[WT_CNT_REVERT]    = count_d[WT_CNT_REVERT] + 2'(revert_event[l].valid);
      count_d[WT_CNT_TRUNC]     = count_d[WT_CNT_TRUNC] + 2'(trunc_event[l].valid);
    end
    count_d[WT_CNT_GAP] = count_d[WT_CNT_GAP] + 2'(move_event.valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_d;
    end
  end

  // ASSERTIONS
  wt_story_t                story_expect;
  wt_story_t [WT_LANES-1:0] lane_last_story;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      story_expect <= '0;
      lane_last_story <= '0;
    end else begin
      story_expect <= story_expect + wt_story_t'(story[0].valid) + wt_story_t'(story[1].valid);
      for (int l = 0; l < WT_LANES; l++) begin
        if (story[l].valid) begin
          lane_last_story[l] <= story[l].story;
        end
      end
    end
  end

  a_story_consecutive_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    story[0].valid |-> story[0].story == story_expect)
  else $error("wt_arb: lane A story number out of order");

  a_story_consecutive_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    story[1].valid |-> story[1].story == story_expect + wt_story_t'(story[0].valid))
  else $error("wt_arb: lane B story number out of order");

  a_same_cycle_win :
  assert property (@(posedge clk) disable iff (!rst_n)
    story[0].valid && story[1].valid
    |-> story[0].feed != story[1].feed || story[0].seq != story[1].seq)
  else $error("wt_arb: both lanes won one sequence in the same cycle");

  // Winners of the last two cycles
  logic     [WT_LANES-1:0]               won_valid_1;
  wt_feed_t [WT_LANES-1:0]               won_feed_1;
  logic     [WT_LANES-1:0][WT_SEQ_W-1:0] won_seq_1;
  logic     [WT_LANES-1:0]               won_valid_2;
  wt_feed_t [WT_LANES-1:0]               won_feed_2;
  logic     [WT_LANES-1:0][WT_SEQ_W-1:0] won_seq_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      won_valid_1 <= '0;
      won_feed_1  <= '0;
      won_seq_1   <= '0;
      won_valid_2 <= '0;
      won_feed_2  <= '0;
      won_seq_2   <= '0;
    end else begin
      for (int l = 0; l < WT_LANES; l++) begin
        won_valid_1[l] <= story[l].valid;
        won_feed_1[l]  <= story[l].feed;
        won_seq_1[l]   <= story[l].seq;
      end
      won_valid_2 <= won_valid_1;
      won_feed_2  <= won_feed_1;
      won_seq_2   <= won_seq_1;
    end
  end

  for (genvar a = 0; a < WT_LANES; a++) begin : g_pair_assert
    for (genvar b = 0; b < WT_LANES; b++) begin : g_other
      a_adjacent_win :
      assert property (@(posedge clk) disable iff (!rst_n)
        story[b].valid && won_valid_1[a]
        |-> story[b].feed != won_feed_1[a] || story[b].seq != won_seq_1[a])
      else $error("wt_arb: one sequence won on adjacent cycles");

      a_two_apart_win :
      assert property (@(posedge clk) disable iff (!rst_n)
        story[b].valid && won_valid_2[a]
        |-> story[b].feed != won_feed_2[a] || story[b].seq != won_seq_2[a])
      else $error("wt_arb: one sequence won two cycles apart");
    end
  end

  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    a_story_before_headline :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_beat[l].valid && lane_beat[l].start
      |-> (story[l].valid && story[l].story == lane_beat[l].story) ||
        (!story[l].valid && lane_last_story[l] == lane_beat[l].story))
    else $error("wt_arb: lane %0d headline starts before its story record", l);

    a_one_header_per_frame :
    assert property (@(posedge clk) disable iff (!rst_n) rx_beat[l].hdr |-> !frame_open[l])
    else $error("wt_arb: line %0d header inside an open frame", l);

    a_verdict_of_winner :
    assert property (@(posedge clk) disable iff (!rst_n)
      verdict[l].valid |-> verdict[l].story == lane_last_story[l] ||
        (story[l].valid && story[l].story == verdict[l].story))
    else $error("wt_arb: lane %0d verdict for a story it does not carry", l);
  end

  a_event_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !event_overflow)
  else $error("wt_arb: event queue overflow");

endmodule
