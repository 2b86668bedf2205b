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
    output wt_busy_t                 busy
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

  // The waiting vector is read through a one-hot copy of the read index, as an AND-OR,
  // because it starts the longest path to the order pick.
  function automatic wt_ord_vec_t vector_pick(input wt_ord_vec_t [Vectors-1:0] entries,
                                              input logic [Vectors-1:0] onehot);
    wt_ord_vec_t value;
    value = '0;
    for (int unsigned v = 0; v < Vectors; v++) begin
      value = value | (entries[v] & {$bits(wt_ord_vec_t){onehot[v]}});
    end
    return value;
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

  always_comb begin
    vector_rearm = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      wt_rule_set_t first_rule;  // one-hot
      if (current_valid[l]) begin
        source[l] = SRC_CURRENT;
        work[l]   = wt_ord_resolve_vec(current[l], hist_tod);
      end else if (vector_count[l] != '0) begin
        source[l] = SRC_VECTOR;
        work[l]   = wt_ord_resolve_vec(vector_pick(vectors[l], vector_select[l]), hist_tod);
      end else if (held_vec_valid[l]) begin
        source[l] = SRC_INTAKE;
        work[l]   = fresh_vec[l];
      end else begin
        source[l] = SRC_NONE;
        work[l]   = fresh_vec[l];
      end
      work_stale[l] = wt_ord_stale(work[l].story.story, newest);
      work_mode[l] = work[l].mode;
      work_at[l] = work[l].at;
      if ((work[l].mode == WT_VEC_ENQUEUE) && !work_stale[l] &&
          story_hit(work[l].story.story, verdict)) begin
        work_mode[l] = WT_VEC_RETRACT;
        work_at[l]   = cycle;
      end
      first_rule = wt_ord_first(work[l].rules);
      work_entry[l] = '{
          story: work[l].story,
          tod_trigger: work[l].tod_trigger,
          tod_pending: work[l].tod_pending,
          stamp: work[l].stamp,
          rule: wt_ord_index(first_rule),
          tmpl: wt_ord_pick_tmpl(first_rule, map_tmpl[work[l].story.bank]),
          oneshot: (first_rule & map_oneshot[work[l].story.bank]) != '0,
          first: 1'b0,
          retracted: 1'b0
      };
      work_rest[l] = work[l].rules & ~first_rule;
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
      // differs from a dropped one only in its kind, so the verdict selects no cycle.
      if (!work_stale[l] && (work[l].mode == WT_VEC_RETRACT)) begin
        log_event[l] = wt_ord_event(WT_EV_RETRACTED, work_entry[l], work[l].at, '0);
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
  always_comb begin
    busy = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (current_valid[l]) begin
        busy.rules[current[l].story.bank] = 1'b1;
        busy.tmpl[current[l].story.tver]  = 1'b1;
      end
      for (int unsigned v = 0; v < Vectors; v++) begin
        if (vector_used[l][v]) begin
          busy.rules[vectors[l][v].story.bank] = 1'b1;
          busy.tmpl[vectors[l][v].story.tver]  = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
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
