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
      wt_rule_set_t arriving_first;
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
      arriving_first = wt_ord_first(arriving.rules);
      overflow_valid[l] = held_vec_valid[l] && (source[l] != SRC_INTAKE) && !vector_push[l];
      overflow_event[l] = wt_ord_event(
        WT_EV_QUEUE_FULL,
        '{
            story: arriving.story,
            tod_trigger: arriving.tod_trigger,
            tod_pending: arriving.tod_pending,
            stamp: arriving.stamp,
            rule: wt_ord_index(arriving_first),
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

  // NEXT WORK
  // The state of the next cycle, as the registers below will hold it, picks the next vector
  // in the order of the sources above.
  source_e [WT_LANES-1:0] source_next;
  wt_ord_vec_t [WT_LANES-1:0] work_next;
  wt_ord_split_t [WT_LANES-1:0] split_next;

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      logic [Vectors-1:0] read_next;  // one-hot
      logic [VectorW:0] count_next;
      wt_ord_vec_t vector_next;
      wt_ord_split_t current_split;
      wt_ord_split_t vector_split;
      read_next = vector_pop[l] ? {vector_select[l][Vectors-2:0], vector_select[l][Vectors-1]} :
          vector_select[l];
      count_next = vector_count[l] + (VectorW + 1)'(vector_push[l]) -
          (VectorW + 1)'(vector_pop[l]);
      vector_next = '0;
      for (int unsigned v = 0; v < Vectors; v++) begin
        wt_ord_vec_t entry;
        if (vector_push[l] && (32'(vector_write[l]) == v)) begin
          entry = fresh_vec[l];
        end else begin
          entry = wt_ord_resolve_vec(vectors[l][v], hist_tod);
          if ((entry.mode == WT_VEC_ENQUEUE) && !wt_ord_stale(entry.story.story, newest) &&
              story_hit(entry.story.story, verdict)) begin
            entry.mode = WT_VEC_RETRACT;
            entry.at   = cycle;
          end
        end
        vector_next = vector_next | (entry & {$bits(wt_ord_vec_t){read_next[v]}});
      end
      // the three splits side by side, and the source only selects
      current_split = wt_ord_split(work_rest[l], work[l].story.bank, map_tmpl, map_oneshot);
      vector_split = wt_ord_split(vector_next.rules, vector_next.story.bank, map_tmpl, map_oneshot);
      if ((source[l] != SRC_NONE) && work_more[l]) begin
        source_next[l] = SRC_CURRENT;
        split_next[l] = current_split;
        work_next[l] = work[l];
        work_next[l].rules = work_rest[l];
        work_next[l].mode = work_mode[l];
        work_next[l].at = work_at[l];
      end else if (count_next != '0) begin
        source_next[l] = SRC_VECTOR;
        split_next[l] = vector_split;
        work_next[l] = vector_next;
      end else if (next_vec_valid[l]) begin
        source_next[l] = SRC_INTAKE;
        split_next[l] = next_split[l];
        work_next[l] = next_vec[l];
      end else begin
        source_next[l] = SRC_NONE;
        split_next[l] = next_split[l];
        work_next[l] = next_vec[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= {WT_LANES{SRC_NONE}};
      work_q <= '0;
      split_q <= '0;
    end else begin
      source_q <= source_next;
      work_q <= work_next;
      split_q <= split_next;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= '0;
      current <= '0;
      vectors <= '0;
      vector_used <= '0;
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
