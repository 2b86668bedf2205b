// Verdict side of the order unit: complete orders of open stories and their verdict answers.
module wt_ord_unret
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter type story_t = wt_story_rec_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type decide_t = wt_decide_t
) (
    input logic clk,
    input logic rst_n,

    input story_t    [WT_LANES-1:0] story,
    input verdict_t  [WT_LANES-1:0] verdict,
    input wt_stamp_t                cycle,

    input logic          complete_valid,  // natural last beat of an order presented
    input wt_ord_entry_t complete_entry,

    output decide_t   [WT_LANES-1:0] decide,
    output logic      [WT_LANES-1:0] event_valid,
    output wt_event_t [WT_LANES-1:0] event_rec,
    output logic      [WT_LANES-1:0] lost     // one record counted but not kept
);

  localparam int unsigned Done = WT_ORD_DONE;
  localparam int unsigned DoneW = $clog2(Done);

  // Each lane has one story whose frame is still arriving. Its complete orders are kept,
  // up to Done of them, so that a bad FCS can log every order it can no longer take back.
  typedef struct packed {
    logic valid;
    wt_ord_story_t story;
    wt_rule_set_t done;
    wt_ord_entry_t [Done-1:0] list;
    logic [DoneW:0] count;
    logic [7:0] extra;  // complete orders past the list
  } open_story_t;

  typedef struct packed {
    logic valid;
    wt_ord_entry_t [Done-1:0] list;
    logic [DoneW:0] count;
    logic [DoneW:0] index;
    logic [7:0] extra;
    wt_stamp_t at;  // verdict cycle
  } drain_t;

  function automatic logic [7:0] add_saturated(input logic [7:0] a, input logic [8:0] b);
    logic [9:0] sum;
    sum = {2'b00, a} + {1'b0, b};
    return (sum > 10'd255) ? 8'hff : sum[7:0];
  endfunction

  open_story_t [WT_LANES-1:0] open;
  drain_t [WT_LANES-1:0] drain;
  open_story_t [WT_LANES-1:0] open_now;  // with the order that completes in this cycle
  logic [WT_LANES-1:0] verdict_match;
  logic [WT_LANES-1:0] unret_now;
  logic [WT_LANES-1:0] start_closed;  // verdict in its story's start cycle

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      open_now[l] = open[l];
      if (complete_valid && open[l].valid && (complete_entry.story.lane == 1'(l)) &&
          (complete_entry.story.story == open[l].story.story)) begin
        open_now[l].done[complete_entry.rule] = 1'b1;
        if (32'(open[l].count) < Done) begin
          open_now[l].list[open[l].count[DoneW-1:0]] = complete_entry;
          open_now[l].count = open[l].count + 1'b1;
        end else begin
          open_now[l].extra = add_saturated(open[l].extra, 9'd1);
        end
      end
      verdict_match[l] = verdict[l].valid && open[l].valid &&
          (open[l].story.story == verdict[l].story);
      unret_now[l] = verdict_match[l] && verdict[l].fcs_bad && (open_now[l].done != '0);
      start_closed[l] = story[l].valid && verdict[l].valid && (verdict[l].story == story[l].story);
    end
  end

  // Records lost to a second bad verdict, with and without the order that completes now,
  // worked out from the registers so that the late completion only selects. A completion
  // adds one to the list or to its saturating count of extra orders.
  logic [WT_LANES-1:0] open_complete;
  logic [WT_LANES-1:0][7:0] lost_open;
  logic [WT_LANES-1:0][7:0] lost_complete;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      logic [7:0] kept;
      logic [8:0] waiting;
      kept = drain[l].extra - 8'(lost[l]);
      waiting = 9'(open[l].count) + 9'(open[l].extra);
      open_complete[l] = complete_valid && open[l].valid &&
          (complete_entry.story.lane == 1'(l)) &&
          (complete_entry.story.story == open[l].story.story) &&
          ((32'(open[l].count) < Done) || (open[l].extra != '1));
      lost_open[l] = add_saturated(kept, waiting);
      lost_complete[l] = add_saturated(kept, waiting + 9'd1);
    end
  end

  // RECORDS
  // The drain gives one record a cycle, stamped with the verdict cycle, and then counts the
  // orders past the list one a cycle as lost.
  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      wt_ord_entry_t entry;
      entry = drain[l].list[drain[l].index[DoneW-1:0]];
      event_valid[l] = drain[l].valid && (drain[l].index < drain[l].count);
      lost[l] = drain[l].valid && (drain[l].index >= drain[l].count) && (drain[l].extra != '0);
      event_rec[l] = wt_ord_event(WT_EV_UNRETRACTABLE, entry, drain[l].at, '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open   <= '0;
      drain  <= '0;
      decide <= '0;
    end else begin
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        open[l] <= open_now[l];
        decide[l].valid <= verdict[l].valid;
        decide[l].story <= verdict[l].story;
        decide[l].close <= verdict_match[l] && (open_now[l].done != '0);
        if (verdict[l].valid) begin
          open[l].valid <= 1'b0;
        end
        // A story whose verdict comes in its start cycle is never open.
        if (story[l].valid) begin
          open[l] <= '{
              valid: !start_closed[l],
              story: '{
                  story: story[l].story,
                  lane: story[l].lane,
                  feed: story[l].feed,
                  seq: story[l].seq,
                  story_id: story[l].story_id,
                  tod_frame: story[l].tod_frame,
                  bank: story[l].ver.rules,
                  tver: story[l].ver.tmpl
              },
              done: '0,
              list: '0,
              count: '0,
              extra: '0
          };
        end

        // drain
        if (event_valid[l]) begin
          drain[l].index <= drain[l].index + 1'b1;
        end else if (lost[l]) begin
          drain[l].extra <= drain[l].extra - 1'b1;
        end else begin
          drain[l].valid <= 1'b0;
        end
        if (unret_now[l]) begin
          if (!(event_valid[l] || lost[l])) begin
            drain[l] <= '{
                valid: 1'b1,
                list: open_now[l].list,
                count: open_now[l].count,
                index: '0,
                extra: open_now[l].extra,
                at: cycle
            };
          end else begin
            // a second bad verdict while the first still drains: its records are lost
            drain[l].extra <= open_complete[l] ? lost_complete[l] : lost_open[l];
          end
        end
      end
    end
  end

  // ASSERTIONS
  a_list_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (32'(open[0].count) <= Done) && (32'(open[1].count) <= Done) &&
      (32'(drain[0].count) <= Done) && (32'(drain[1].count) <= Done))
  else $error("wt_ord_unret: complete order list over its size");

  a_drain_index :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (drain[0].index <= drain[0].count) && (drain[1].index <= drain[1].count))
  else $error("wt_ord_unret: drain read past its list");

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide[0].valid && decide[1].valid |-> decide[0].story != decide[1].story)
  else $error("wt_ord_unret: two verdicts for one story in one cycle");

  a_lost_select :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      ((open_complete[0] ? lost_complete[0] : lost_open[0]) == add_saturated(
          drain[0].extra - 8'(lost[0]), 9'(open_now[0].count) + 9'(open_now[0].extra))) &&
      ((open_complete[1] ? lost_complete[1] : lost_open[1]) == add_saturated(
          drain[1].extra - 8'(lost[1]), 9'(open_now[1].count) + 9'(open_now[1].extra))))
  else $error("wt_ord_unret: lost record count differs from the list it stands for");

  a_complete_story :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid[0] |-> drain[0].list[drain[0].index[DoneW-1:0]].story.lane == 1'b0)
  else $error("wt_ord_unret: unretractable record of another lane");

  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    a_start_verdict_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_closed[l] |=> !open[l].valid && !decide[l].close)
    else $error("wt_ord_unret: story with its verdict in its start cycle left open on lane %0d", l);
  end

endmodule
