// Fire intake of the order unit: story slots, first-order creation and the held stage.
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

  localparam int unsigned Slots = 1 << WT_SLOT_W;
  localparam int unsigned HoldW = $clog2(WT_ORD_HOLD + 1);
  localparam int unsigned FirstShare = WT_ORD_FIRST_SHARE;

  typedef logic [WT_SLOT_W-1:0] slot_index_t;

  typedef struct packed {
    logic valid;
    logic fired;  // first fire seen
    logic closing;  // verdict seen, hold running
    logic [HoldW-1:0] hold;
    wt_ord_story_t story;
  } slot_t;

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

  // STORY SLOTS
  slot_t [Slots-1:0] slots;
  logic [(1 << WT_STORY_W)-1:0] bad_q;  // story numbers with a bad FCS verdict

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots <= '0;
      bad_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slots[s].valid && slots[s].closing) begin
          if (slots[s].hold == '0) begin
            slots[s].valid <= 1'b0;
          end else begin
            slots[s].hold <= slots[s].hold - 1'b1;
          end
        end
      end
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (verdict[l].valid && slots[slot_index_t'(verdict[l].story)].valid &&
            (slots[slot_index_t'(verdict[l].story)].story.story == verdict[l].story)) begin
          slots[slot_index_t'(verdict[l].story)].closing <= 1'b1;
          slots[slot_index_t'(verdict[l].story)].hold <= HoldW'(WT_ORD_HOLD);
        end
        if (verdict[l].valid && verdict[l].fcs_bad) begin
          bad_q[verdict[l].story] <= 1'b1;
        end
        if (fire[l].valid) begin
          slots[slot_index_t'(fire[l].story)].fired <= 1'b1;
        end
      end
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (story[l].valid) begin
          slots[slot_index_t'(story[l].story)] <= '{
              valid: 1'b1,
              fired: 1'b0,
              closing: 1'b0,
              hold: '0,
              story: '{
                  story: story[l].story,
                  lane: story[l].lane,
                  feed: story[l].feed,
                  seq: story[l].seq,
                  story_id: story[l].story_id,
                  tod_frame: story[l].tod_frame,
                  bank: story[l].ver.rules,
                  tver: story[l].ver.tmpl
              }
          };
          bad_q[story[l].story] <= 1'b0;
        end
      end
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
      slot_t slot;
      logic bad_now;
      wt_rule_set_t rest;
      slot = slots[slot_index_t'(fire[l].story)];
      slot.story.story = fire[l].story;
      intake_bank[l] = slot.story.bank;
      bad_now = bad_q[fire[l].story] || story_hit(fire[l].story, verdict);
      intake_candidate[l] = fire[l].valid && !slot.fired && !bad_now;
      intake_created[l] = intake_candidate[l] && !wt_ord_stale(fire[l].story, newest) &&
          (32'(waiting) < FirstShare);
      if (intake_created[l]) begin
        waiting = waiting + 1'b1;
      end
      intake_first[l] = '{
          story: slot.story,
          tod_trigger: '0,
          tod_pending: 1'b1,
          stamp: fire[l].stamp,
          rule: fire_first[l].rule,
          tmpl: fire_first[l].tmpl[slot.story.bank],
          oneshot: fire_first[l].oneshot[slot.story.bank],
          first: 1'b1,
          retracted: 1'b0
      };
      rest = intake_candidate[l] ? fire_first_rest[l] : fire[l].rules;

      // The split of the rules left to the expander is worked out for both outcomes of the
      // first-order test, which only selects.
      intake_split[l] = intake_candidate[l] ?
          wt_ord_split_of(fire_second[l], fire_second_rest[l], slot.story.bank) :
          wt_ord_split_of(fire_first[l], fire_first_rest[l], slot.story.bank);

      // whether rules remain, worked out beside the first-order test and not after it
      intake_vec_valid[l] = fire[l].valid && (intake_candidate[l] ? fire_two[l] : fire_any[l]);
      intake_vec[l] = '{
          mode: bad_now ? WT_VEC_RETRACT : WT_VEC_ENQUEUE,
          at: cycle,
          rules: rest,
          story: slot.story,
          tod_trigger: '0,
          tod_pending: 1'b1,
          stamp: fire[l].stamp
      };
      if (fire[l].valid && bad_now) begin
        intake_rearm = intake_rearm | (fire[l].rules & map_oneshot[slot.story.bank]);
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
  // Busy is that of the next cycle. A slot closes when its hold runs out, and a story that
  // starts takes its slot with the versions it was given.
  wt_busy_t busy_now;  // busy of this cycle, for the check

  always_comb begin
    busy = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      logic used;
      logic bank;
      logic tver;
      used = slots[s].valid && !(slots[s].closing && (slots[s].hold == '0));
      bank = slots[s].story.bank;
      tver = slots[s].story.tver;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (story[l].valid && (32'(slot_index_t'(story[l].story)) == s)) begin
          used = 1'b1;
          bank = story[l].ver.rules;
          tver = story[l].ver.tmpl;
        end
      end
      if (used) begin
        busy.rules[bank] = 1'b1;
        busy.tmpl[tver]  = 1'b1;
      end
    end
    for (int unsigned l = 0; l < WT_LANES; l++) begin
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
    for (int unsigned s = 0; s < Slots; s++) begin
      if (slots[s].valid) begin
        busy_now.rules[slots[s].story.bank] = 1'b1;
        busy_now.tmpl[slots[s].story.tver]  = 1'b1;
      end
    end
    for (int unsigned l = 0; l < WT_LANES; l++) begin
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
  else $error("wt_ord_intake: busy of the next cycle differs from the slots");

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

endmodule
