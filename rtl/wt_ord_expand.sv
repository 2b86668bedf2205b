// Expanders of the order unit: one rule a cycle per lane into a further order or a log record.
module wt_ord_expand
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type verdict_t = wt_verdict_t
) (
    input logic clk,
    input logic rst_n,

    input verdict_t  [WT_LANES-1:0] verdict,
    input wt_stamp_t                cycle,
    input wt_story_t                newest,
    input wt_tod_t   [WT_LANES-1:0] hist_tod,  // trigger ToD of the fires two cycles back

    input logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl,
    input logic [1:0][WT_RULES-1:0]                map_oneshot,

    // held stage of the intake
    input logic        [WT_LANES-1:0] held_vec_valid,
    input wt_ord_vec_t [WT_LANES-1:0] fresh_vec,
    input logic [WT_LANES-1:0][WT_RULE_W-1:0] fresh_rule,  // lowest rule of fresh_vec
    input logic        [WT_LANES-1:0] next_vec_valid,  // held stage of the next cycle
    input wt_ord_vec_t [WT_LANES-1:0] next_vec,
    input wt_ord_split_t [WT_LANES-1:0] next_split,  // of the rules of next_vec

    // further order queue
    input  logic          [$clog2(CFG.order_queue-WT_ORD_FIRST_SHARE):0] further_count,
    output logic          [                                WT_LANES-1:0] enqueue,
    output wt_ord_entry_t [                                WT_LANES-1:0] enqueue_entry,

    output logic      [WT_LANES-1:0] log_valid,
    output wt_event_t [WT_LANES-1:0] log_event,
    output logic      [WT_LANES-1:0] log_pending,  // trigger ToD still to be filled in
    output logic      [WT_LANES-1:0] overflow_valid,
    output wt_event_t [WT_LANES-1:0] overflow_event,
    output logic      [WT_RULES-1:0] rearm,
    output wt_busy_t                 busy  // of the next cycle
);

  localparam int unsigned FurtherShare = CFG.order_queue - WT_ORD_FIRST_SHARE;
  localparam int unsigned Vectors = WT_ORD_VECTORS;
  localparam int unsigned VectorW = $clog2(Vectors);

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_CURRENT,
    SRC_VECTOR,
    SRC_INTAKE
  } source_e;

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

  // EXPANDERS
  // Each lane turns one rule a cycle into a further-order entry or a log record, so the
  // line path never waits for the order stream.
  logic [WT_LANES-1:0] current_valid;
  wt_ord_vec_t [WT_LANES-1:0] current;
  wt_ord_vec_t [WT_LANES-1:0][Vectors-1:0] vectors;
  logic [WT_LANES-1:0][Vectors-1:0] vector_used;
  logic [WT_LANES-1:0][Vectors-1:0][WT_RULE_W-1:0] vector_rule;  // lowest rule of each vector
  logic [WT_LANES-1:0][VectorW-1:0] vector_read;
  logic [WT_LANES-1:0][Vectors-1:0] vector_select;  // one-hot copy of vector_read
  logic [WT_LANES-1:0][VectorW-1:0] vector_write;
  logic [WT_LANES-1:0][VectorW:0] vector_count;

  source_e [WT_LANES-1:0] source;
  wt_ord_vec_t [WT_LANES-1:0] work;
  logic [WT_LANES-1:0] work_stale;
  wt_ord_vec_e [WT_LANES-1:0] work_mode;
  wt_stamp_t [WT_LANES-1:0] work_at;
  wt_ord_entry_t [WT_LANES-1:0] work_entry;
  wt_rule_set_t [WT_LANES-1:0] work_rest;
  logic [WT_LANES-1:0] work_more;  // rules left after this one
  logic [WT_LANES-1:0] enqueue_request;
  logic [WT_LANES-1:0] vector_push;
  logic [WT_LANES-1:0] vector_pop;
  wt_rule_set_t vector_rearm;

  // WORK REGISTER
  // The vector that each expander works on is chosen a cycle ahead and held in work_q, so
  // that the rule split and the order pick start from a register. A vector from the intake
  // takes the verdicts of its own cycle as the held stage does, and its trigger ToD is not
  // back yet. The others take the ToD now and the verdicts through work_mode below.
  // The split of the vector's lowest rule is worked out with it, from the map of the cycle
  // before. A bank in use is never written, so the map entry is the one read now.
  source_e [WT_LANES-1:0] source_q;
  wt_ord_vec_t [WT_LANES-1:0] work_q;
  wt_ord_split_t [WT_LANES-1:0] split_q;

  always_comb begin
    vector_rearm = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      source[l] = source_q[l];
      if (source_q[l] == SRC_INTAKE) begin
        work[l] = work_q[l];
        if ((work_q[l].mode == WT_VEC_ENQUEUE) && story_hit(work_q[l].story.story, verdict)) begin
          work[l].mode = WT_VEC_RETRACT;
          work[l].at   = cycle;
        end
      end else begin
        work[l] = wt_ord_resolve_vec(work_q[l], hist_tod);
      end
      work_stale[l] = wt_ord_stale(work[l].story.story, newest);
      work_mode[l] = work[l].mode;
      work_at[l] = work[l].at;
      if ((work[l].mode == WT_VEC_ENQUEUE) && !work_stale[l] &&
          story_hit(work[l].story.story, verdict)) begin
        work_mode[l] = WT_VEC_RETRACT;
        work_at[l]   = cycle;
      end
      work_entry[l] = '{
          story: work[l].story,
          tod_trigger: work[l].tod_trigger,
          tod_pending: work[l].tod_pending,
          stamp: work[l].stamp,
          rule: split_q[l].rule,
          tmpl: split_q[l].tmpl,
          oneshot: split_q[l].oneshot,
          first: 1'b0,
          retracted: 1'b0
      };
      work_rest[l] = split_q[l].rest;
      work_more[l] = (work_rest[l] != '0) && !work_stale[l];
      enqueue_request[l] = (source[l] != SRC_NONE) && !work_stale[l] &&
          (work_mode[l] == WT_VEC_ENQUEUE);
      vector_pop[l] = (source[l] == SRC_VECTOR);
      vector_push[l] = held_vec_valid[l] && (source[l] != SRC_INTAKE) &&
          ((32'(vector_count[l]) < Vectors) || vector_pop[l]);

      // rearm for records a verdict retracts now
      if (current_valid[l] && (current[l].mode == WT_VEC_ENQUEUE) &&
          !wt_ord_stale(current[l].story.story, newest) &&
          story_hit(current[l].story.story, verdict)) begin
        vector_rearm = vector_rearm | (current[l].rules & map_oneshot[current[l].story.bank]);
      end
      for (int unsigned v = 0; v < Vectors; v++) begin
        if (vector_used[l][v] && (vectors[l][v].mode == WT_VEC_ENQUEUE) &&
            !wt_ord_stale(vectors[l][v].story.story, newest) &&
            story_hit(vectors[l][v].story.story, verdict)) begin
          vector_rearm = vector_rearm |
              (vectors[l][v].rules & map_oneshot[vectors[l][v].story.bank]);
        end
      end
    end
    enqueue[0] = enqueue_request[0] && (32'(further_count) < FurtherShare);
    enqueue[1] = enqueue_request[1] && (32'(further_count) + 32'(enqueue[0]) < FurtherShare);
  end

  assign enqueue_entry = work_entry;
  assign rearm = vector_rearm;

  // LOG RECORDS
  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      wt_ord_vec_t arriving;
      wt_rule_set_t arriving_first;  // one-hot
      log_valid[l] = (source[l] != SRC_NONE) && !enqueue[l];
      log_pending[l] = work[l].tod_pending;
      // A record retracted before keeps its cycle, and one that a verdict retracts now
      // differs from a dropped one only in its kind, so the verdict selects no cycle. The
      // choice is made on work_q, because a held vector takes the verdicts of this cycle
      // into its own mode.
      if (!work_stale[l] && (work_q[l].mode == WT_VEC_RETRACT)) begin
        log_event[l] = wt_ord_event(WT_EV_RETRACTED, work_entry[l], work_q[l].at, '0);
      end else begin
        log_event[l] = wt_ord_event(WT_EV_QUEUE_FULL, work_entry[l], cycle, '0);
        if (!work_stale[l] && (work_mode[l] == WT_VEC_RETRACT)) begin
          log_event[l].kind = WT_EV_RETRACTED;
        end
      end

      // a record that finds 4 records waiting is dropped whole
      arriving = fresh_vec[l];
      arriving_first = wt_rule_set_t'(1) << fresh_rule[l];
      overflow_valid[l] = held_vec_valid[l] && (source[l] != SRC_INTAKE) && !vector_push[l];
      overflow_event[l] = wt_ord_event(
        WT_EV_QUEUE_FULL,
        '{
            story: arriving.story,
            tod_trigger: arriving.tod_trigger,
            tod_pending: arriving.tod_pending,
            stamp: arriving.stamp,
            rule: fresh_rule[l],
            tmpl: wt_ord_pick_tmpl(arriving_first, map_tmpl[arriving.story.bank]),
            oneshot: 1'b0,
            first: 1'b0,
            retracted: 1'b0
        },
        cycle,
        '0
      );
    end
  end

  // LOWEST RULE LEFT
  // The lowest rule left in the work register and its map entries come from the search tree,
  // whose levels carry keep, so that synthesis does not chain the search or the reads over all
  // 256 rules, as it does where it finds time.
  wt_ord_pick_t  [WT_LANES-1:0] rest_lowest;
  wt_rule_set_t  [WT_LANES-1:0] rest_after;  // without the lowest rule left
  wt_ord_split_t [WT_LANES-1:0] current_split;

  for (genvar l = 0; l < WT_LANES; l++) begin : g_lowest
    wt_ord_lowest #(
        .SECOND(1'b0)
    ) u_lowest (
        .rules(work_rest[l]),
        .map_tmpl(map_tmpl),
        .map_oneshot(map_oneshot),
        .first(rest_lowest[l]),
        .first_rest(rest_after[l]),
        /* verilator lint_off PINCONNECTEMPTY */
        .any(),
        .two(),
        .second(),
        .second_rest()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      current_split[l] = wt_ord_split_of(rest_lowest[l], rest_after[l], work[l].story.bank);
    end
  end

  // NEXT WORK
  // The state of the next cycle, as the registers below will hold it, picks the next vector
  // in the order of the sources above.
  // The waiting vector that the next cycle may take is selected by registers set a cycle
  // ahead (take_q, and take_fresh_q for the vector pushed now), since a select from the work
  // register would reach every bit of every vector. Its split looks the map up at the lowest
  // rule kept with each vector, so that no search over the rules follows the select. Both
  // selects have a copy of their own for the rules, and the copies carry keep, because
  // synthesis joins equal registers.
  source_e [WT_LANES-1:0] source_next;
  wt_ord_vec_t [WT_LANES-1:0] work_next;
  wt_ord_split_t [WT_LANES-1:0] split_next;
  logic [WT_LANES-1:0][Vectors-1:0] read_next;  // one-hot
  logic [WT_LANES-1:0][VectorW:0] count_next;
  wt_ord_vec_t [WT_LANES-1:0] vector_next;
  wt_ord_split_t [WT_LANES-1:0] vector_split;
  logic [WT_LANES-1:0][Vectors-1:0] take_next;
  logic [WT_LANES-1:0] take_fresh_next;
  (* keep *) logic [WT_LANES-1:0][Vectors-1:0] take_q;  // read_next, one-hot
  (* keep *) logic [WT_LANES-1:0][Vectors-1:0] take_rules_q;
  (* keep *) logic [WT_LANES-1:0] take_fresh_q;  // read_next is the slot pushed now
  (* keep *) logic [WT_LANES-1:0] take_fresh_rules_q;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      wt_rule_set_t vector_rules;
      logic [WT_RULE_W-1:0] vector_first;
      logic vector_bank;
      wt_rule_set_t first_rule;  // one-hot
      logic [1:0][WT_TMPL_W-1:0] tmpl;
      logic [1:0] oneshot;
      logic [VectorW-1:0] write_next;
      logic push_next;
      read_next[l] = vector_pop[l] ?
          {vector_select[l][Vectors-2:0], vector_select[l][Vectors-1]} : vector_select[l];
      count_next[l] = vector_count[l] + (VectorW + 1)'(vector_push[l]) -
          (VectorW + 1)'(vector_pop[l]);

      // waiting vectors as this cycle leaves them
      vector_next[l] = '0;
      vector_rules = '0;
      vector_first = '0;
      vector_bank = 1'b0;
      for (int unsigned v = 0; v < Vectors; v++) begin
        wt_ord_vec_t entry;
        entry = wt_ord_resolve_vec(vectors[l][v], hist_tod);
        if ((entry.mode == WT_VEC_ENQUEUE) && !wt_ord_stale(entry.story.story, newest) &&
            story_hit(entry.story.story, verdict)) begin
          entry.mode = WT_VEC_RETRACT;
          entry.at   = cycle;
        end
        vector_next[l] = vector_next[l] | (entry & {$bits(wt_ord_vec_t){take_q[l][v]}});
        vector_rules = vector_rules | (vectors[l][v].rules & {WT_RULES{take_rules_q[l][v]}});
        vector_first = vector_first | (vector_rule[l][v] & {WT_RULE_W{take_rules_q[l][v]}});
        vector_bank = vector_bank | (vectors[l][v].story.bank && take_rules_q[l][v]);
      end
      if (take_fresh_q[l]) begin
        vector_next[l] = fresh_vec[l];
      end
      if (take_fresh_rules_q[l]) begin
        vector_rules = fresh_vec[l].rules;
        vector_first = fresh_rule[l];
        vector_bank = fresh_vec[l].story.bank;
      end

      // the split of a waiting vector from its lowest rule
      first_rule = wt_rule_set_t'(1) << vector_first;
      for (int unsigned b = 0; b < 2; b++) begin
        tmpl[b] = wt_ord_pick_tmpl(first_rule, map_tmpl[b]);
        oneshot[b] = (first_rule & map_oneshot[b]) != '0;
      end
      vector_split[l] = '{
          rule: vector_first,
          tmpl: tmpl[vector_bank],
          oneshot: oneshot[vector_bank],
          rest: vector_rules & ~first_rule
      };

      // the three splits side by side, and the source only selects
      if ((source[l] != SRC_NONE) && work_more[l]) begin
        source_next[l] = SRC_CURRENT;
        split_next[l] = current_split[l];
        work_next[l] = work[l];
        work_next[l].rules = work_rest[l];
        work_next[l].mode = work_mode[l];
        work_next[l].at = work_at[l];
      end else if (count_next[l] != '0) begin
        source_next[l] = SRC_VECTOR;
        split_next[l] = vector_split[l];
        work_next[l] = vector_next[l];
      end else if (next_vec_valid[l]) begin
        source_next[l] = SRC_INTAKE;
        split_next[l] = next_split[l];
        work_next[l] = next_vec[l];
      end else begin
        source_next[l] = SRC_NONE;
        split_next[l] = next_split[l];
        work_next[l] = next_vec[l];
      end

      // selects of the next cycle, with its pop and push
      take_next[l] = (source_next[l] == SRC_VECTOR) ?
          {read_next[l][Vectors-2:0], read_next[l][Vectors-1]} : read_next[l];
      write_next = vector_write[l] + VectorW'(vector_push[l]);
      push_next = next_vec_valid[l] && (source_next[l] != SRC_INTAKE) &&
          ((32'(count_next[l]) < Vectors) || (source_next[l] == SRC_VECTOR));
      take_fresh_next[l] = push_next && take_next[l][write_next];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= {WT_LANES{SRC_NONE}};
      work_q <= '0;
      split_q <= '0;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        take_q[l] <= (Vectors)'(1);
        take_rules_q[l] <= (Vectors)'(1);
      end
      take_fresh_q <= '0;
      take_fresh_rules_q <= '0;
    end else begin
      source_q <= source_next;
      work_q <= work_next;
      split_q <= split_next;
      take_q <= take_next;
      take_rules_q <= take_next;
      take_fresh_q <= take_fresh_next;
      take_fresh_rules_q <= take_fresh_next;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= '0;
      current <= '0;
      vectors <= '0;
      vector_used <= '0;
      vector_rule <= '0;
      vector_read <= '0;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        vector_select[l] <= (Vectors)'(1);
      end
      vector_write <= '0;
      vector_count <= '0;
    end else begin
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        for (int unsigned v = 0; v < Vectors; v++) begin
          if (vectors[l][v].tod_pending) begin
            vectors[l][v].tod_trigger <= hist_tod[vectors[l][v].story.lane];
            vectors[l][v].tod_pending <= 1'b0;
          end
          if ((vectors[l][v].mode == WT_VEC_ENQUEUE) &&
              !wt_ord_stale(vectors[l][v].story.story, newest) &&
              story_hit(vectors[l][v].story.story, verdict)) begin
            vectors[l][v].mode <= WT_VEC_RETRACT;
            vectors[l][v].at   <= cycle;
          end
        end

        if (source[l] != SRC_NONE) begin
          current_valid[l] <= work_more[l];
          current[l] <= work[l];
          current[l].rules <= work_rest[l];
          current[l].mode <= work_mode[l];
          current[l].at <= work_at[l];
        end

        if (vector_pop[l]) begin
          vector_used[l][vector_read[l]] <= 1'b0;
          vector_read[l] <= vector_read[l] + 1'b1;
          vector_select[l] <= {vector_select[l][Vectors-2:0], vector_select[l][Vectors-1]};
        end
        if (vector_push[l]) begin
          vectors[l][vector_write[l]] <= fresh_vec[l];
          vector_rule[l][vector_write[l]] <= fresh_rule[l];
          vector_used[l][vector_write[l]] <= 1'b1;
          vector_write[l] <= vector_write[l] + 1'b1;
        end
        vector_count[l] <= vector_count[l] + (VectorW + 1)'(vector_push[l]) -
            (VectorW + 1)'(vector_pop[l]);
      end
    end
  end

  // BUSY
  // Busy is that of the next cycle. A vector that is popped is free and one that is pushed
  // adds its story.
  wt_busy_t busy_now;  // busy of this cycle, for the check

  always_comb begin
    busy = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      logic kept;
      logic bank;
      logic tver;
      kept = (source[l] != SRC_NONE) ? work_more[l] : current_valid[l];
      bank = (source[l] != SRC_NONE) ? work[l].story.bank : current[l].story.bank;
      tver = (source[l] != SRC_NONE) ? work[l].story.tver : current[l].story.tver;
      if (kept) begin
        busy.rules[bank] = 1'b1;
        busy.tmpl[tver]  = 1'b1;
      end
      for (int unsigned v = 0; v < Vectors; v++) begin
        if (vector_used[l][v] && !(vector_pop[l] && vector_select[l][v])) begin
          busy.rules[vectors[l][v].story.bank] = 1'b1;
          busy.tmpl[vectors[l][v].story.tver]  = 1'b1;
        end
      end
      if (vector_push[l]) begin
        busy.rules[fresh_vec[l].story.bank] = 1'b1;
        busy.tmpl[fresh_vec[l].story.tver]  = 1'b1;
      end
    end
  end

  always_comb begin
    busy_now = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (current_valid[l]) begin
        busy_now.rules[current[l].story.bank] = 1'b1;
        busy_now.tmpl[current[l].story.tver]  = 1'b1;
      end
      for (int unsigned v = 0; v < Vectors; v++) begin
        if (vector_used[l][v]) begin
          busy_now.rules[vectors[l][v].story.bank] = 1'b1;
          busy_now.tmpl[vectors[l][v].story.tver]  = 1'b1;
        end
      end
    end
  end

  // Lowest rules kept with the vectors and the push into the selected slot, for the checks
  logic [WT_LANES-1:0][Vectors-1:0] rule_kept;
  logic [WT_LANES-1:0] take_fresh_now;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      for (int unsigned v = 0; v < Vectors; v++) begin
        rule_kept[l][v] = !vector_used[l][v] ||
            ((wt_rule_set_t'(1) << vector_rule[l][v]) == wt_ord_first(vectors[l][v].rules));
      end
      take_fresh_now[l] = vector_push[l] && read_next[l][vector_write[l]];
    end
  end

  // ASSERTIONS
  a_busy_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> busy_now == $past(busy))
  else $error("wt_ord_expand: busy of the next cycle differs from the vectors");

  // One implication each, because Verilator does not apply disable iff to implications joined
  // by and, which then fire on the power-up state while reset is held.
  a_work_source :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (source_q[0] == (current_valid[0] ? SRC_CURRENT : (vector_count[0] != '0) ? SRC_VECTOR :
                       held_vec_valid[0] ? SRC_INTAKE : SRC_NONE)) &&
      (source_q[1] == (current_valid[1] ? SRC_CURRENT : (vector_count[1] != '0) ? SRC_VECTOR :
                       held_vec_valid[1] ? SRC_INTAKE : SRC_NONE)))
  else $error("wt_ord_expand: work register source differs from the expander state");

  a_work_current :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (!current_valid[0] || (work_q[0] == current[0])) &&
      (!current_valid[1] || (work_q[1] == current[1])))
  else $error("wt_ord_expand: work register differs from the rules in progress");

  a_work_vector :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (source_q[0] != SRC_VECTOR || (work_q[0] == vectors[0][vector_read[0]])) &&
      (source_q[1] != SRC_VECTOR || (work_q[1] == vectors[1][vector_read[1]])))
  else $error("wt_ord_expand: work register differs from the waiting vector");

  a_work_intake :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (source_q[0] != SRC_INTAKE || (work_q[0].rules == fresh_vec[0].rules) &&
       (work_q[0].story == fresh_vec[0].story) && (work_q[0].stamp == fresh_vec[0].stamp)) &&
      (source_q[1] != SRC_INTAKE || (work_q[1].rules == fresh_vec[1].rules) &&
       (work_q[1].story == fresh_vec[1].story) && (work_q[1].stamp == fresh_vec[1].stamp)))
  else $error("wt_ord_expand: work register differs from the held vector");

  a_work_split :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      ((source_q[0] == SRC_NONE) ||
       (split_q[0] == wt_ord_split(work_q[0].rules, work_q[0].story.bank, map_tmpl, map_oneshot))) &&
      ((source_q[1] == SRC_NONE) ||
       (split_q[1] == wt_ord_split(work_q[1].rules, work_q[1].story.bank, map_tmpl, map_oneshot))))
  else $error("wt_ord_expand: rule split of the work register differs from the map of this cycle");

  a_take_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (take_q == read_next) && (take_rules_q == read_next) &&
      (take_fresh_q == take_fresh_now) && (take_fresh_rules_q == take_fresh_now))
  else $error("wt_ord_expand: vector select set a cycle ahead differs from the read index");

  a_current_split :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (current_split[0] == wt_ord_split(work_rest[0], work[0].story.bank, map_tmpl, map_oneshot)) &&
      (current_split[1] == wt_ord_split(work_rest[1], work[1].story.bank, map_tmpl, map_oneshot)))
  else $error("wt_ord_expand: split from the search tree differs from a plain search");

  a_vector_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (rule_kept == '1))
  else $error("wt_ord_expand: lowest rule kept with a waiting vector differs from its rules");

  a_vector_split :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      ((count_next[0] == '0) || (vector_split[0] == wt_ord_split(
          vector_next[0].rules, vector_next[0].story.bank, map_tmpl, map_oneshot))) &&
      ((count_next[1] == '0) || (vector_split[1] == wt_ord_split(
          vector_next[1].rules, vector_next[1].story.bank, map_tmpl, map_oneshot))))
  else $error("wt_ord_expand: split of the next waiting vector differs from a search of its rules");

  a_vector_select :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (vector_select[0] == (Vectors)'(1) << vector_read[0]) &&
      (vector_select[1] == (Vectors)'(1) << vector_read[1]))
  else $error("wt_ord_expand: one-hot vector select and read index disagree");

  a_vector_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (32'(vector_count[0]) <= Vectors) && (32'(vector_count[1]) <= Vectors))
  else $error("wt_ord_expand: fire vector buffer over its size");

  a_vector_used :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (unsigned'($countones(vector_used[0])) == 32'(vector_count[0])) &&
      (unsigned'($countones(vector_used[1])) == 32'(vector_count[1])))
  else $error("wt_ord_expand: fire vector count and used entries disagree");

  // One implication each, because Verilator does not apply disable iff to implications joined
  // by and, which then fire on the power-up state while reset is held.
  a_vector_pop :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (!vector_pop[0] || vector_used[0][vector_read[0]]) &&
      (!vector_pop[1] || vector_used[1][vector_read[1]]))
  else $error("wt_ord_expand: fire vector taken from an empty slot");

  a_vector_push :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      !(vector_push[0] && !vector_pop[0] && vector_used[0][vector_write[0]]) &&
      !(vector_push[1] && !vector_pop[1] && vector_used[1][vector_write[1]]))
  else $error("wt_ord_expand: fire vector written over a waiting one");

  a_enqueue_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue[1] && enqueue_request[0] |-> enqueue[0])
  else $error("wt_ord_expand: lane B created a further order ahead of lane A");

endmodule
