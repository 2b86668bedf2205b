// Start decision of the order unit: pick, checks, caps, descriptors and the client order ID.
module wt_ord_start
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type story_t = wt_story_rec_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type twr_t = wt_twr_t,
    parameter type settings_t = wt_settings_t
) (
    input logic clk,
    input logic rst_n,

    input story_t    [WT_LANES-1:0] story,
    input verdict_t  [WT_LANES-1:0] verdict,
    input twr_t                     twr,
    input wt_ver_t                  ver,
    input settings_t                settings,
    input logic                     kill,         // sticky kill or its cause this cycle
    input logic                     second_tick,
    input wt_stamp_t                cycle,
    input wt_story_t                newest,
    input logic                     first_soon,   // a first order is due one slot later

    // queue side
    input  logic                         first_head_valid,
    input  wt_ord_entry_t                first_head,
    input  wt_ord_shape_t                first_head_shape,
    input  wt_story_t     [         1:0] first_head_story,  // copies: count and cap lookups
    input  logic          [WT_LANES-1:0] first_bypass_valid,
    input  wt_ord_entry_t [WT_LANES-1:0] first_bypass,
    output wt_ord_shape_t [WT_LANES-1:0] first_bypass_shape,
    output wt_ord_take_e                 first_take,
    input  logic                         further_head_valid,
    input  wt_ord_entry_t                further_head,
    input  wt_story_t     [         1:0] further_head_story,
    output logic                         further_pop,
    input  logic                         further_new_valid,
    input  logic                         further_new_lane,  // the new order is lane B's
    input  wt_ord_entry_t [WT_LANES-1:0] further_lane_new,
    output logic                         further_take_new,

    // stream side
    input logic          replay_valid,
    input wt_ord_entry_t replay_entry,
    input wt_ord_id_t    replay_order_id,
    input wt_ord_shape_t replay_shape,
    input logic          issuing,          // an order still has words to read
    input logic          current_first,    // and it is a first order
    input logic          current_replay,   // or the replay, which is never cut
    input logic          credit,           // room in the output buffer
    input logic          record_free,

    output logic           first_valid,
    output wt_ord_entry_t  first_candidate,
    output wt_ord_winner_e winner,
    output logic           can_start,
    output logic           go,
    output wt_ord_start_t  start,

    output logic      start_event_valid,
    output wt_event_t start_event
);

  localparam int unsigned Templates = CFG.templates;
  localparam int unsigned TmplW = $clog2(Templates);

  function automatic logic story_hit(input wt_story_t number, input verdict_t [WT_LANES-1:0] v);
    logic found;
    found = 1'b0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (v[l].valid && v[l].fcs_bad && (v[l].story == number)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Kind of the check that drops an order, or WT_EV_ORDER if it may start
  function automatic wt_event_e check_kind(input logic retracted, input logic stale,
                                           input logic killed, input logic story_capped,
                                           input logic second_capped);
    if (retracted) begin
      return WT_EV_RETRACTED;
    end else if (stale) begin
      return WT_EV_QUEUE_FULL;
    end else if (killed) begin
      return WT_EV_KILLED;
    end else if (story_capped) begin
      return WT_EV_CAP_STORY;
    end else if (second_capped) begin
      return WT_EV_CAP_SECOND;
    end
    return WT_EV_ORDER;
  endfunction

  // DESCRIPTORS
  twr_t twr_q;
  logic twr_bank_q;
  wt_tmpl_desc_t [1:0][Templates-1:0] descriptors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_q <= '0;
      twr_bank_q <= 1'b0;
    end else begin
      twr_q <= twr;
      twr_bank_q <= ~ver.tmpl;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < 2; v++) begin
        for (int unsigned t = 0; t < Templates; t++) begin
          descriptors[v][t] <= '0;
        end
      end
    end else if (twr_q.valid && (twr_q.table_id == WT_TBL_TDESC) &&
                 (32'(twr_q.addr) < Templates)) begin
      descriptors[twr_bank_q][TmplW'(twr_q.addr)] <= twr_q.data[$bits(wt_tmpl_desc_t)-1:0];
    end
  end

  // CANDIDATES
  // Every check is worked out for each candidate from its own registers, and the pick
  // then only selects, so the lookups run beside the due compare and not after it. The
  // three sources of a first order (queue head, lane A and lane B intake) are checked
  // apart for the same reason.
  localparam int unsigned Sources = 1 + WT_LANES;

  // Outcome of one candidate. The kind leaves out the verdicts of this cycle, which arrive
  // late and act only on the final select through hit.
  typedef struct packed {
    wt_event_e kind;
    logic stale;
    logic hit;  // bad verdict for its story in this cycle
    logic due;
    logic [15:0] delay;  // of its start record
    wt_stamp_t due_cycle;
  } outcome_t;

  wt_ord_entry_t [Sources-1:0] source_entry;
  wt_story_t [Sources-1:0] count_index;  // story numbers for the count lookup
  wt_story_t [Sources-1:0] cap_index;  // and for the cap lookup
  wt_story_t [Sources-1:0] further_count_index;
  wt_story_t [Sources-1:0] further_cap_index;
  wt_ord_shape_t [Sources-1:0] source_shape;
  logic [Sources-1:0][7:0] source_story_count;
  outcome_t [Sources-1:0] source_outcome;
  logic [(1 << WT_STORY_W)-1:0][7:0] story_count;  // orders started, by story number
  logic count_pending;  // a start of the last cycle, not yet in story_count
  wt_story_t count_story;
  logic [7:0] count_base;  // count before the pending start
  logic [7:0] count_value;
  logic [15:0] second_count;
  logic [15:0] second_effective;
  logic second_full;
  logic [1:0] first_index;
  wt_ord_take_e first_source;
  wt_ord_shape_t first_shape;
  logic [7:0] first_story_count;
  outcome_t first_outcome;
  wt_ord_entry_t [Sources-1:0] further_entry;
  wt_ord_shape_t [Sources-1:0] further_source_shape;
  logic [Sources-1:0][7:0] further_source_count;
  outcome_t [Sources-1:0] further_source_outcome;
  logic [1:0] further_index;
  logic further_valid;
  wt_ord_entry_t further_candidate;
  wt_ord_shape_t further_shape;
  logic [7:0] further_story_count;
  outcome_t further_outcome;
  outcome_t replay_outcome;

  // Descriptors of the intake candidates, also kept with them in the queue. A version in
  // use is never written, so a descriptor read at the held stage, or kept with a replay,
  // is the one the start would read.
  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      first_bypass_shape[l] =
          wt_ord_shape(descriptors[first_bypass[l].story.tver][first_bypass[l].tmpl[TmplW-1:0]]);
    end
  end

  // A count is written a cycle after its start, and until then it is taken from the
  // pending register, so that the late go reaches only that register and not every count.
  function automatic logic [7:0] started_count(input wt_story_t number,
                                               input logic [(1 << WT_STORY_W)-1:0][7:0] counts,
                                               input logic pending,
                                               input wt_story_t pending_story,
                                               input logic [7:0] pending_value);
    if (pending && (pending_story == number)) begin
      return pending_value;
    end
    return counts[number];
  endfunction

  // The cap is compared for every story at once, so that a candidate looks up one bit.
  logic [(1 << WT_STORY_W)-1:0] story_capped;
  logic pending_capped;

  always_comb begin
    for (int unsigned n = 0; n < (1 << WT_STORY_W); n++) begin
      story_capped[n] = story_count[n] >= settings.story_cap;
    end
    pending_capped = count_value >= settings.story_cap;
  end

  function automatic logic capped_story(input wt_story_t number,
                                        input logic [(1 << WT_STORY_W)-1:0] capped,
                                        input logic pending, input wt_story_t pending_story,
                                        input logic pending_value);
    if (pending && (pending_story == number)) begin
      return pending_value;
    end
    return capped[number];
  endfunction

  // Verdicts do not act on stale orders, whose story number may already be reused. The
  // start record's delay is the due slack itself, because the record is stamped two cycles
  // after the pick and the due cycle lies two cycles after the due pick.
  function automatic outcome_t candidate_outcome(input wt_ord_entry_t entry, input logic replay,
                                                 input logic story_capped_now,
                                                 input verdict_t [WT_LANES-1:0] v,
                                                 input wt_story_t newest_now, input logic killed,
                                                 input logic second_capped,
                                                 input wt_stamp_t now);
    outcome_t outcome;
    wt_stamp_t slack;
    outcome.stale = wt_ord_stale(entry.story.story, newest_now);
    outcome.hit = story_hit(entry.story.story, v);
    outcome.kind = check_kind(
      !outcome.stale && entry.retracted,
      outcome.stale,
      killed,
      !replay && story_capped_now,
      !replay && second_capped
    );
    slack = wt_ord_diff(now, entry.stamp, wt_stamp_t'(WT_N - 2));
    outcome.due = !slack[WT_STAMP_W-1];
    outcome.delay = outcome.due ? 16'(slack) : '0;
    outcome.due_cycle = entry.stamp + wt_stamp_t'(WT_N);
    return outcome;
  endfunction

  function automatic wt_event_e final_kind(input logic hit, input logic stale,
                                          input wt_event_e kind);
    return (hit && !stale) ? WT_EV_RETRACTED : kind;
  endfunction

  always_comb begin
    second_effective = second_tick ? '0 : second_count;
    second_full = second_effective >= settings.second_cap;

    source_entry = {first_bypass[1], first_bypass[0], first_head};
    source_shape = {first_bypass_shape[1], first_bypass_shape[0], first_head_shape};
    count_index = {first_bypass[1].story.story, first_bypass[0].story.story, first_head_story[0]};
    cap_index = {first_bypass[1].story.story, first_bypass[0].story.story, first_head_story[1]};
    for (int unsigned i = 0; i < Sources; i++) begin
      source_story_count[i] = started_count(
        count_index[i], story_count, count_pending, count_story, count_value
      );
      source_outcome[i] = candidate_outcome(
        source_entry[i],
        1'b0,
        capped_story(cap_index[i], story_capped, count_pending, count_story, pending_capped),
        verdict,
        newest,
        kill,
        second_full,
        cycle
      );
    end

    first_valid = first_head_valid || (first_bypass_valid != '0);
    if (first_head_valid) begin
      first_index  = 2'd0;
      first_source = WT_TAKE_HEAD;
    end else if (first_bypass_valid[0]) begin
      first_index  = 2'd1;
      first_source = WT_TAKE_BYPASS_A;
    end else begin
      first_index  = 2'd2;
      first_source = WT_TAKE_BYPASS_B;
    end
    first_candidate = source_entry[first_index];
    first_shape = source_shape[first_index];
    first_story_count = source_story_count[first_index];
    first_outcome = source_outcome[first_index];

    // The queue head, or while the queue is empty an order that an expander creates now.
    // The lane of a new order depends on the verdicts of this cycle, so the head and both
    // lanes are checked apart, as the first-order sources are.
    further_entry = {further_lane_new[1], further_lane_new[0], further_head};
    further_count_index = {
      further_lane_new[1].story.story, further_lane_new[0].story.story, further_head_story[0]
    };
    further_cap_index = {
      further_lane_new[1].story.story, further_lane_new[0].story.story, further_head_story[1]
    };
    for (int unsigned i = 0; i < Sources; i++) begin
      further_source_shape[i] = wt_ord_shape(
          descriptors[further_entry[i].story.tver][further_entry[i].tmpl[TmplW-1:0]]);
      further_source_count[i] = started_count(
        further_count_index[i], story_count, count_pending, count_story, count_value
      );
      further_source_outcome[i] = candidate_outcome(
        further_entry[i],
        1'b0,
        capped_story(
          further_cap_index[i], story_capped, count_pending, count_story, pending_capped
        ),
        verdict,
        newest,
        kill,
        second_full,
        cycle
      );
    end

    further_valid = further_head_valid || further_new_valid;
    if (further_head_valid) begin
      further_index = 2'd0;
    end else begin
      further_index = further_new_lane ? 2'd2 : 2'd1;
    end
    further_candidate = further_entry[further_index];
    further_shape = further_source_shape[further_index];
    further_story_count = further_source_count[further_index];
    further_outcome = further_source_outcome[further_index];
    replay_outcome = candidate_outcome(
      replay_entry, 1'b1, 1'b0, verdict, newest, kill, 1'b0, cycle
    );
  end

  // PICK
  // First orders, then the replay, then further orders. The replay and further orders
  // give way to a first order due one slot later, so that it finds the stream free.
  // The data of the start follow the pick made without that rule, because first_soon comes
  // late from the fire intake; it only withholds the start.
  wt_ord_id_t order_id_now;
  logic stream_free;
  logic first_wins;
  wt_ord_winner_e pick;  // winner before first_soon
  outcome_t win_outcome;
  logic win_ok;  // passes every check but the verdicts of this cycle
  wt_ord_entry_t win_entry;

  always_comb begin
    first_wins = first_valid && first_outcome.due;
    if (first_wins) begin
      pick = WT_WIN_FIRST;
      win_entry = first_candidate;
      win_outcome = first_outcome;
    end else if (replay_valid) begin
      pick = WT_WIN_REPLAY;
      win_entry = replay_entry;
      win_outcome = replay_outcome;
    end else if (further_valid && further_outcome.due) begin
      pick = WT_WIN_FURTHER;
      win_entry = further_candidate;
      win_outcome = further_outcome;
    end else begin
      pick = WT_WIN_NONE;
      win_entry = further_candidate;
      win_outcome = further_outcome;
    end
    winner = (first_soon && !first_wins) ? WT_WIN_NONE : pick;

    stream_free = first_wins ? !(issuing && (current_first || current_replay)) : !issuing;
    can_start = (winner != WT_WIN_NONE) && stream_free && credit && record_free;
    win_ok = (win_outcome.kind == WT_EV_ORDER);
    go = can_start && win_ok && !win_outcome.hit;

    first_take = ((winner == WT_WIN_FIRST) && can_start) ? first_source : WT_TAKE_NONE;
    further_pop = (winner == WT_WIN_FURTHER) && can_start && further_head_valid;
    further_take_new = (winner == WT_WIN_FURTHER) && can_start && !further_head_valid;
    start_event_valid = can_start && !(win_ok && !win_outcome.hit);
    start_event = wt_ord_event(
      final_kind(win_outcome.hit, win_outcome.stale, win_outcome.kind),
      win_entry,
      cycle + wt_stamp_t'(2),
      '0
    );
    start_event.delay = win_outcome.delay;

    start.entry = win_entry;
    start.first = (pick == WT_WIN_FIRST);
    start.replay = (pick == WT_WIN_REPLAY);
    start.due_cycle = win_outcome.due_cycle;
    case (pick)
      WT_WIN_FIRST: begin
        start.order_id = order_id_now;
        start.shape = first_shape;
      end
      WT_WIN_REPLAY: begin
        start.order_id = replay_order_id;
        start.shape = replay_shape;
      end
      default: begin
        start.order_id = order_id_now;
        start.shape = further_shape;
      end
    endcase
  end

  // CAPS AND ORDER ID
  // The client order ID restarts from the base whenever the host commits a new base.
  logic [63:0] order_id_q;
  logic order_id_step;  // an order started last cycle
  logic order_id_carry;  // into the upper half
  logic [63:0] order_id_base_q;
  logic order_id_loaded;
  logic order_id_reload;
  logic counted;

  assign order_id_reload = !order_id_loaded || (settings.order_id_base != order_id_base_q);
  assign order_id_now = order_id_reload ?
      '{value: settings.order_id_base, step: 1'b0, carry: 1'b0} :
      '{value: order_id_q, step: order_id_step, carry: order_id_carry};
  assign counted = go && (winner != WT_WIN_REPLAY);

  // The counts after a start are ready for each candidate, and the start only picks one.
  logic count_first;
  logic count_further;
  logic [15:0] second_next;

  assign count_first = go && (winner == WT_WIN_FIRST);
  assign count_further = go && (winner == WT_WIN_FURTHER);
  // The pending count is incremented after its register, away from the late pick.
  assign count_value = count_base + 8'(count_base != '1);
  assign second_next = second_effective + 16'(second_effective != '1);

  // A story that starts again in the cycle of a start clears its count, pending or not.
  wt_story_t count_story_next;
  logic count_restart;

  always_comb begin
    count_story_next = (winner == WT_WIN_FIRST) ? first_candidate.story.story :
        further_candidate.story.story;
    count_restart = 1'b0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (story[l].valid && (story[l].story == count_story_next)) begin
        count_restart = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_id_q <= '0;
      order_id_step <= 1'b0;
      order_id_carry <= 1'b0;
      order_id_base_q <= '0;
      order_id_loaded <= 1'b0;
      story_count <= '0;
      count_pending <= 1'b0;
      count_story <= '0;
      count_base <= '0;
      second_count <= '0;
    end else begin
      order_id_loaded <= 1'b1;
      order_id_base_q <= settings.order_id_base;
      if (order_id_reload) begin
        order_id_q <= settings.order_id_base;
        order_id_carry <= 1'b0;
      end else begin
        {order_id_carry, order_id_q[31:0]} <= {1'b0, order_id_q[31:0]} + 33'(order_id_step);
        order_id_q[63:32] <= order_id_q[63:32] + 32'(order_id_carry);
      end
      order_id_step <= counted;
      count_pending <= (count_first || count_further) && !count_restart;
      count_story <= count_story_next;
      count_base <= (winner == WT_WIN_FIRST) ? first_story_count : further_story_count;
      if (count_pending) begin
        story_count[count_story] <= count_value;
      end
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (story[l].valid) begin
          story_count[story[l].story] <= '0;
        end
      end
      second_count <= counted ? second_next : second_effective;
    end
  end

  // Plain differences of the picked entry, for the check
  wt_stamp_t win_slack_plain;
  wt_story_t win_age_plain;

  assign win_slack_plain = cycle - win_entry.stamp - wt_stamp_t'(WT_N - 2);
  assign win_age_plain = newest - win_entry.story.story;

  // ASSERTIONS
  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) credit |-> record_free)
  else $error("wt_ord_start: room in the output buffer but no free order record");

  a_replay_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && (winner == WT_WIN_FIRST) |-> !(issuing && current_replay))
  else $error("wt_ord_start: first order started over a replay");

  a_soon_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_soon |-> (winner != WT_WIN_REPLAY) && (winner != WT_WIN_FURTHER))
  else $error("wt_ord_start: replay or further order picked a slot before a due first order");

  a_first_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      (first_take != WT_TAKE_NONE) |-> first_valid && (winner == WT_WIN_FIRST))
  else $error("wt_ord_start: first order taken without a first order picked");

  a_count_forward :
  assert property (@(posedge clk) disable iff (!rst_n) count_first |=>
      count_pending || (story_count[$past(first_candidate.story.story)] == '0))
  else $error("wt_ord_start: story count of a first order neither pending nor cleared");

  a_pick_soon :
  assert property (@(posedge clk) disable iff (!rst_n) can_start |-> (winner == pick))
  else $error("wt_ord_start: start data picked for another candidate than the one started");

  a_pick_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick == WT_WIN_FIRST) || (pick == WT_WIN_FURTHER) |-> win_outcome.due)
  else $error("wt_ord_start: first or further order picked before it is due");

  a_outcome_due :
  assert property (@(posedge clk) disable iff (!rst_n) can_start |->
      (start.due_cycle == start.entry.stamp + wt_stamp_t'(WT_N)) &&
      (start_event.delay == wt_ord_delay(cycle + wt_stamp_t'(2), start.entry.stamp)))
  else $error("wt_ord_start: due cycle or delay of the start differs from its entry");

  a_outcome_plain :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (win_outcome.due == !win_slack_plain[WT_STAMP_W-1]) &&
      (win_outcome.delay == (win_outcome.due ? 16'(win_slack_plain) : '0)) &&
      (win_outcome.stale == (32'(win_age_plain) >= WT_ORD_STALE)))
  else $error("wt_ord_start: due test, delay or age of the pick differs from a plain difference");

  a_outcome_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) go |->
      wt_ord_stale(start.entry.story.story, newest) ||
      !(start.entry.retracted || story_hit(start.entry.story.story, verdict)))
  else $error("wt_ord_start: order started for a story with a bad verdict");

  a_go_checked :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> can_start && !start_event_valid)
  else $error("wt_ord_start: order started and dropped in one cycle");

endmodule
