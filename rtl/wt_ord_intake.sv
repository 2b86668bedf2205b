// Fire intake of the order unit: story table, first-order creation and the held stage.
module wt_ord_intake
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter type fire_t = wt_fire_t,
    parameter type story_t = wt_story_rec_t,
    parameter type verdict_t = wt_verdict_t
) (
    input logic clk,
    input logic rst_n,

    input fire_t     [WT_LANES-1:0] fire,
    input logic      [WT_LANES-1:0] fire_ahead_valid,  // at the unit's port, a cycle before fire
    input wt_story_t [WT_LANES-1:0] fire_ahead_story,
    input story_t    [WT_LANES-1:0] story,
    input verdict_t  [WT_LANES-1:0] verdict,
    input wt_stamp_t                cycle,
    input wt_story_t                newest,

    input logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl,
    input logic [1:0][WT_RULES-1:0]                map_oneshot,

    // first orders waiting in the queue at the start of the cycle
    input logic [$clog2(WT_ORD_FIRST_SHARE):0] first_count,

    // first order due two cycles after a pick made now
    output logic first_soon,

    // held stage, one cycle after the fire
    output logic          [WT_LANES-1:0] held_first_valid,  // created
    output wt_ord_entry_t [WT_LANES-1:0] fresh_first,
    output logic          [WT_LANES-1:0] held_vec_valid,
    output wt_ord_vec_t   [WT_LANES-1:0] fresh_vec,
    output logic [WT_LANES-1:0][WT_RULE_W-1:0] fresh_rule,  // lowest rule of fresh_vec
    output logic          [WT_LANES-1:0] next_vec_valid,  // held stage of the next cycle
    output wt_ord_vec_t   [WT_LANES-1:0] next_vec,
    output wt_ord_split_t [WT_LANES-1:0] next_split,

    // first orders not created, logged in the cycle of the fire
    output logic      [WT_LANES-1:0] full_valid,
    output wt_event_t [WT_LANES-1:0] full_event,

    output logic     [WT_RULES-1:0] rearm,
    output wt_busy_t                busy  // of the next cycle
);

  localparam int unsigned Stories = 1 << WT_STORY_W;
  localparam int unsigned HoldW = $clog2(WT_ORD_HOLD + 2);
  localparam logic [HoldW-1:0] HoldStart = HoldW'(WT_ORD_HOLD + 1);
  localparam int unsigned FirstShare = WT_ORD_FIRST_SHARE;

  // Story fields that only the records and patches of its orders read
  typedef struct packed {
    logic [WT_SEQ_W-1:0] seq;
    logic [WT_SID_W-1:0] story_id;
    wt_tod_t tod_frame;
  } wide_t;

  // Story fields kept in registers
  typedef struct packed {
    wt_feed_t feed;
    logic bank;  // rule bank
    logic tver;  // template version
  } story_small_t;

  // Story of a lane whose verdict is still to come
  typedef struct packed {
    logic valid;
    wt_story_t story;
    logic bank;
    logic tver;
  } open_t;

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

  // STORY TABLE
  // A story's fires and verdict come on its own lane, so each lane keeps the stories it
  // started, one entry per story number. An entry lasts until its lane starts another story of
  // that number, long after the story's orders are stale. Verdicts are taken after the starts,
  // so that a verdict in its story's start cycle is kept.
  story_small_t [WT_LANES-1:0][Stories-1:0] story_small;
  logic [WT_LANES-1:0][Stories-1:0] fired_q;  // first fire seen
  logic [WT_LANES-1:0][Stories-1:0] bad_q;  // bad FCS verdict seen

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      story_small <= '0;
      fired_q <= '0;
      bad_q <= '0;
    end else begin
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (fire[l].valid) begin
          fired_q[l][fire[l].story] <= 1'b1;
        end
        if (story[l].valid) begin
          story_small[l][story[l].story] <= '{
              feed: story[l].feed,
              bank: story[l].ver.rules,
              tver: story[l].ver.tmpl
          };
          fired_q[l][story[l].story] <= 1'b0;
          bad_q[l][story[l].story] <= 1'b0;
        end
        if (verdict[l].valid && verdict[l].fcs_bad) begin
          bad_q[l][verdict[l].story] <= 1'b1;
        end
      end
    end
  end

  // STORY LOOKUP
  // The fields of a fire's story are read with the fire at the unit's port, so they come from
  // registers and the RAM and not through a select of every story. A fire reaches the port long
  // after its story starts, never in the start cycle, so no write needs a bypass.
  wide_t [WT_LANES-1:0] wide_write;
  wide_t [WT_LANES-1:0] wide_read;
  story_small_t [WT_LANES-1:0] small_read;

  for (genvar l = 0; l < WT_LANES; l++) begin : g_fields
    assign wide_write[l] = '{
            seq: story[l].seq,
            story_id: story[l].story_id,
            tod_frame: story[l].tod_frame
        };

    wt_ram_1r1w #(
        .DEPTH(Stories),
        .WIDTH($bits(wide_t))
    ) u_fields (
        .clk(clk),
        .rst_n(rst_n),
        .we(story[l].valid),
        .waddr(story[l].story),
        .wdata(wide_write[l]),
        .re(fire_ahead_valid[l]),
        .raddr(fire_ahead_story[l]),
        .rdata(wide_read[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      small_read <= '0;
    end else begin
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        small_read[l] <= story_small[l][fire_ahead_story[l]];
      end
    end
  end

  wt_ord_story_t [WT_LANES-1:0] fire_story;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      fire_story[l] = '{
          story: fire[l].story,
          lane: 1'(l),
          feed: small_read[l].feed,
          seq: wide_read[l].seq,
          story_id: wide_read[l].story_id,
          tod_frame: wide_read[l].tod_frame,
          bank: small_read[l].bank,
          tver: small_read[l].tver
      };
    end
  end

  // VERSIONS IN USE
  // A story holds its versions from its start until WT_ORD_HOLD cycles after its verdict. One
  // count for each version runs from the latest verdict of a story that used it. A verdict in
  // its story's start cycle starts the count at once, and the story is never open.
  open_t [WT_LANES-1:0] open_q;
  open_t [WT_LANES-1:0] open_next;
  logic [1:0][HoldW-1:0] hold_rules_q;
  logic [1:0][HoldW-1:0] hold_rules_next;
  logic [1:0][HoldW-1:0] hold_tmpl_q;
  logic [1:0][HoldW-1:0] hold_tmpl_next;
  logic [WT_LANES-1:0] start_closed;  // verdict in the start cycle
  logic [WT_LANES-1:0] closing;
  logic [WT_LANES-1:0] closing_bank;
  logic [WT_LANES-1:0] closing_tver;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      start_closed[l] = story[l].valid && verdict[l].valid && (verdict[l].story == story[l].story);
      closing[l] = start_closed[l] ||
          (verdict[l].valid && open_q[l].valid && (open_q[l].story == verdict[l].story));
      closing_bank[l] = start_closed[l] ? story[l].ver.rules : open_q[l].bank;
      closing_tver[l] = start_closed[l] ? story[l].ver.tmpl : open_q[l].tver;
      open_next[l] = open_q[l];
      if (closing[l]) begin
        open_next[l].valid = 1'b0;
      end
      if (story[l].valid) begin
        open_next[l] = '{
            valid: !start_closed[l],
            story: story[l].story,
            bank: story[l].ver.rules,
            tver: story[l].ver.tmpl
        };
      end
    end
    for (int unsigned v = 0; v < 2; v++) begin
      hold_rules_next[v] = hold_rules_q[v] - HoldW'(hold_rules_q[v] != '0);
      hold_tmpl_next[v]  = hold_tmpl_q[v] - HoldW'(hold_tmpl_q[v] != '0);
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (closing[l] && (closing_bank[l] == 1'(v))) begin
          hold_rules_next[v] = HoldStart;
        end
        if (closing[l] && (closing_tver[l] == 1'(v))) begin
          hold_tmpl_next[v] = HoldStart;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      hold_rules_q <= '0;
      hold_tmpl_q <= '0;
    end else begin
      open_q <= open_next;
      hold_rules_q <= hold_rules_next;
      hold_tmpl_q <= hold_tmpl_next;
    end
  end

  // LOWEST RULES
  // The two lowest rules of each fire are searched side by side, since the expander takes the
  // second after a first order and the lowest otherwise.
  logic [WT_LANES-1:0] fire_any;
  logic [WT_LANES-1:0] fire_two;  // two rules or more
  wt_ord_pick_t [WT_LANES-1:0] fire_first;
  wt_ord_pick_t [WT_LANES-1:0] fire_second;
  wt_rule_set_t [WT_LANES-1:0] fire_first_rest;  // without the lowest rule
  wt_rule_set_t [WT_LANES-1:0] fire_second_rest;  // without the two lowest rules

  for (genvar l = 0; l < WT_LANES; l++) begin : g_lowest
    wt_ord_lowest #(
        .SECOND(1'b1)
    ) u_lowest (
        .rules(fire[l].rules),
        .map_tmpl(map_tmpl),
        .map_oneshot(map_oneshot),
        .any(fire_any[l]),
        .two(fire_two[l]),
        .first(fire_first[l]),
        .second(fire_second[l]),
        .first_rest(fire_first_rest[l]),
        .second_rest(fire_second_rest[l])
    );
  end

  // INTAKE
  // The lowest rule of a story's first fire is its first order; it skips the expander so
  // that it can be picked one cycle after the fire. It is created only if the first-order
  // share has room at the start of the cycle, counting the held first orders, which wait
  // already, and lane A's first order of this cycle for lane B.
  logic [WT_LANES-1:0] intake_candidate;
  logic [WT_LANES-1:0] intake_bank;  // rule bank of the fire's story
  logic [WT_LANES-1:0] intake_created;
  wt_ord_entry_t [WT_LANES-1:0] intake_first;
  logic [WT_LANES-1:0] intake_vec_valid;
  wt_ord_vec_t [WT_LANES-1:0] intake_vec;
  wt_ord_split_t [WT_LANES-1:0] intake_split;  // of the rules left to the expander
  wt_rule_set_t intake_rearm;
  logic [$clog2(FirstShare)+1:0] waiting;

  always_comb begin
    intake_rearm = '0;
    waiting = ($clog2(FirstShare) + 2)'(first_count) +
        ($clog2(FirstShare) + 2)'(held_first_valid[0]) +
        ($clog2(FirstShare) + 2)'(held_first_valid[1]);
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      logic bad_now;
      wt_rule_set_t rest;
      intake_bank[l] = fire_story[l].bank;
      bad_now = bad_q[l][fire[l].story] || story_hit(fire[l].story, verdict);
      intake_candidate[l] = fire[l].valid && !fired_q[l][fire[l].story] && !bad_now;
      intake_created[l] = intake_candidate[l] && !wt_ord_stale(fire[l].story, newest) &&
          (32'(waiting) < FirstShare);
      if (intake_created[l]) begin
        waiting = waiting + 1'b1;
      end
      intake_first[l] = '{
          story: fire_story[l],
          tod_trigger: '0,
          tod_pending: 1'b1,
          stamp: fire[l].stamp,
          rule: fire_first[l].rule,
          tmpl: fire_first[l].tmpl[fire_story[l].bank],
          oneshot: fire_first[l].oneshot[fire_story[l].bank],
          first: 1'b1,
          retracted: 1'b0
      };
      rest = intake_candidate[l] ? fire_first_rest[l] : fire[l].rules;

      // The split of the rules left to the expander is worked out for both outcomes of the
      // first-order test, which only selects.
      intake_split[l] = intake_candidate[l] ?
          wt_ord_split_of(fire_second[l], fire_second_rest[l], fire_story[l].bank) :
          wt_ord_split_of(fire_first[l], fire_first_rest[l], fire_story[l].bank);

      // whether rules remain, worked out beside the first-order test and not after it
      intake_vec_valid[l] = fire[l].valid && (intake_candidate[l] ? fire_two[l] : fire_any[l]);
      intake_vec[l] = '{
          mode: bad_now ? WT_VEC_RETRACT : WT_VEC_ENQUEUE,
          at: cycle,
          rules: rest,
          story: fire_story[l],
          tod_trigger: '0,
          tod_pending: 1'b1,
          stamp: fire[l].stamp
      };
      if (fire[l].valid && bad_now) begin
        intake_rearm = intake_rearm | (fire[l].rules & map_oneshot[fire_story[l].bank]);
      end
    end
  end

  // The first order created now is due three cycles on, one slot after a pick made now.
  always_comb begin
    first_soon = 1'b0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (intake_created[l] &&
          (wt_ord_diff(cycle, fire[l].stamp, wt_stamp_t'(WT_N - 3)) == '0)) begin
        first_soon = 1'b1;
      end
      if (held_first_valid[l] &&
          (wt_ord_diff(cycle, fresh_first[l].stamp, wt_stamp_t'(WT_N - 3)) == '0)) begin
        first_soon = 1'b1;
      end
    end
  end

  // HELD STAGE
  wt_ord_entry_t [WT_LANES-1:0] held_first;
  logic [WT_LANES-1:0] held_full;
  wt_stamp_t held_cycle;
  wt_ord_vec_t [WT_LANES-1:0] held_vec;
  logic [WT_LANES-1:0][WT_RULE_W-1:0] held_rule;
  wt_rule_set_t held_rearm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_first_valid <= '0;
      held_first <= '0;
      held_full <= '0;
      held_cycle <= '0;
      held_vec_valid <= '0;
      held_vec <= '0;
      held_rule <= '0;
    end else begin
      held_first_valid <= intake_created;
      held_first <= intake_first;
      held_full <= intake_candidate & ~intake_created;
      held_cycle <= cycle;
      held_vec_valid <= intake_vec_valid;
      held_vec <= intake_vec;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        held_rule[l] <= intake_split[l].rule;
      end
    end
  end

  // A verdict in this cycle retracts what is held. The trigger ToD follows a cycle later.
  always_comb begin
    held_rearm = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      logic hit;
      hit = story_hit(held_first[l].story.story, verdict);
      fresh_first[l] = held_first[l];
      fresh_first[l].retracted = hit;
      if (held_first_valid[l] && hit && held_first[l].oneshot) begin
        held_rearm[held_first[l].rule] = 1'b1;
      end
      fresh_vec[l] = held_vec[l];
      if (held_vec_valid[l] && (held_vec[l].mode == WT_VEC_ENQUEUE) &&
          story_hit(held_vec[l].story.story, verdict)) begin
        fresh_vec[l].mode = WT_VEC_RETRACT;
        fresh_vec[l].at = cycle;
        held_rearm = held_rearm | (held_vec[l].rules & map_oneshot[held_vec[l].story.bank]);
      end
      full_valid[l] = held_full[l];
      full_event[l] = wt_ord_event(WT_EV_QUEUE_FULL, fresh_first[l], held_cycle, '0);
    end
  end

  assign rearm = intake_rearm | held_rearm;
  assign next_vec_valid = intake_vec_valid;
  assign next_vec = intake_vec;
  assign next_split = intake_split;
  assign fresh_rule = held_rule;

  // BUSY
  // Busy is that of the next cycle.
  wt_busy_t busy_now;  // busy of this cycle, for the check

  always_comb begin
    busy = '0;
    for (int unsigned v = 0; v < 2; v++) begin
      busy.rules[v] = hold_rules_next[v] != '0;
      busy.tmpl[v]  = hold_tmpl_next[v] != '0;
    end
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (open_next[l].valid) begin
        busy.rules[open_next[l].bank] = 1'b1;
        busy.tmpl[open_next[l].tver]  = 1'b1;
      end
      if (intake_created[l]) begin
        busy.tmpl[intake_first[l].story.tver] = 1'b1;
      end
      if (intake_vec_valid[l]) begin
        busy.rules[intake_vec[l].story.bank] = 1'b1;
        busy.tmpl[intake_vec[l].story.tver]  = 1'b1;
      end
    end
  end

  always_comb begin
    busy_now = '0;
    for (int unsigned v = 0; v < 2; v++) begin
      busy_now.rules[v] = hold_rules_q[v] != '0;
      busy_now.tmpl[v]  = hold_tmpl_q[v] != '0;
    end
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (open_q[l].valid) begin
        busy_now.rules[open_q[l].bank] = 1'b1;
        busy_now.tmpl[open_q[l].tver]  = 1'b1;
      end
      if (held_first_valid[l]) begin
        busy_now.tmpl[held_first[l].story.tver] = 1'b1;
      end
      if (held_vec_valid[l]) begin
        busy_now.rules[held_vec[l].story.bank] = 1'b1;
        busy_now.tmpl[held_vec[l].story.tver]  = 1'b1;
      end
    end
  end

  // Plain searches of the fire's rules, for the checks
  wt_ord_split_t [WT_LANES-1:0] plain_first;  // split at the lowest rule
  wt_ord_split_t [WT_LANES-1:0] plain_split;
  wt_rule_set_t [WT_LANES-1:0] plain_rest;
  logic [WT_LANES-1:0] plain_vec_valid;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      plain_first[l] = wt_ord_split(fire[l].rules, intake_bank[l], map_tmpl, map_oneshot);
      plain_split[l] = intake_candidate[l] ?
          wt_ord_split(plain_first[l].rest, intake_bank[l], map_tmpl, map_oneshot) : plain_first[l];
      plain_rest[l] = intake_candidate[l] ? plain_first[l].rest : fire[l].rules;
      plain_vec_valid[l] = fire[l].valid && (plain_rest[l] != '0);
    end
  end

  // ASSERTIONS
  a_busy_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> busy_now == $past(busy))
  else $error("wt_ord_intake: busy of the next cycle differs from the story state");

  a_first_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |-> 32'(first_count) + 32'(held_first_valid[0]) + 32'(held_first_valid[1]) <= FirstShare)
  else $error("wt_ord_intake: more first orders created than the share holds");

  a_full_not_created :
  assert property (@(posedge clk) disable iff (!rst_n) (held_full & held_first_valid) == '0)
  else $error("wt_ord_intake: first order both created and logged as not created");

  a_lowest_tree :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (intake_split == plain_split) && (intake_vec_valid == plain_vec_valid) &&
      (intake_vec[0].rules == plain_rest[0]) && (intake_vec[1].rules == plain_rest[1]))
  else $error("wt_ord_intake: split from the search tree differs from a plain search");

  a_first_tree :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (intake_first[0].rule == plain_first[0].rule) &&
      (intake_first[0].tmpl == plain_first[0].tmpl) &&
      (intake_first[0].oneshot == plain_first[0].oneshot) &&
      (intake_first[1].rule == plain_first[1].rule) &&
      (intake_first[1].tmpl == plain_first[1].tmpl) &&
      (intake_first[1].oneshot == plain_first[1].oneshot))
  else $error("wt_ord_intake: first order from the search tree differs from a plain search");

  a_vector_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_vec_valid[0] && held_vec[0].mode == WT_VEC_RETRACT |-> !held_first_valid[0])
  else $error("wt_ord_intake: order created for a story with a bad verdict");

  for (genvar l = 0; l < WT_LANES; l++) begin : g_lane_assert
    a_start_verdict_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_closed[l] && verdict[l].fcs_bad |=> bad_q[l][$past(story[l].story)])
    else $error("wt_ord_intake: bad verdict in its story's start cycle lost on lane %0d", l);

    a_start_verdict_hold :
    assert property (@(posedge clk) disable iff (!rst_n) start_closed[l] |=>
        !open_q[l].valid && (hold_tmpl_q[$past(story[l].ver.tmpl)] == HoldStart))
    else $error("wt_ord_intake: verdict in the start cycle did not start the hold on lane %0d", l);

    a_verdict_story :
    assert property (@(posedge clk) disable iff (!rst_n) verdict[l].valid |-> closing[l])
    else $error("wt_ord_intake: verdict on lane %0d for a story that is not open there", l);

    a_story_lane :
    assert property (@(posedge clk) disable iff (!rst_n) story[l].valid |-> story[l].lane == 1'(l))
    else $error("wt_ord_intake: story record on lane %0d names the other lane", l);

    a_fire_after_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire_ahead_valid[l] && story[l].valid |-> story[l].story != fire_ahead_story[l])
    else $error("wt_ord_intake: fire on lane %0d in the start cycle of its story", l);
  end

endmodule
