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

    input logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl,
    input logic [1:0][WT_RULES-1:0]                map_oneshot,

    // held stage of the intake
    input wt_ord_entry_t [WT_LANES-1:0] fresh_first,
    input logic          [WT_LANES-1:0] held_vec_valid,
    input wt_ord_vec_t   [WT_LANES-1:0] fresh_vec,
    input logic          [WT_LANES-1:0] first_share_full,

    // unretractable logs from the verdict side
    input  logic        [WT_LANES-1:0] unret_valid,
    input  wt_ord_vec_t [WT_LANES-1:0] unret_vec,
    output logic        [WT_LANES-1:0] unret_lost,

    // further order queue
    input  logic          [$clog2(CFG.order_queue-WT_ORD_FIRST_SHARE):0] further_count,
    output logic          [                                WT_LANES-1:0] enqueue,
    output wt_ord_entry_t [                                WT_LANES-1:0] enqueue_entry,

    output logic      [WT_LANES-1:0] log_valid,
    output wt_event_t [WT_LANES-1:0] log_event,
    output logic      [WT_LANES-1:0] overflow_valid,
    output wt_event_t [WT_LANES-1:0] overflow_event,
    output logic      [WT_RULES-1:0] rearm,
    output wt_busy_t                 busy
);

  localparam int unsigned FurtherShare = CFG.order_queue - WT_ORD_FIRST_SHARE;
  localparam int unsigned Vectors = WT_ORD_VECTORS;
  localparam int unsigned VectorW = $clog2(Vectors);

  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_CURRENT,
    SRC_UNRET,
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

  // INTAKE VECTORS
  // A first order that finds its share full is logged through the expander.
  logic [WT_LANES-1:0] fresh_vec_valid;
  wt_ord_vec_t [WT_LANES-1:0] intake_vector;
  wt_rule_set_t [WT_LANES-1:0] intake_first;  // one-hot

  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      fresh_vec_valid[l] = held_vec_valid[l] || first_share_full[l];
      intake_vector[l]   = fresh_vec[l];
      if (first_share_full[l]) begin
        intake_vector[l].rules[fresh_first[l].rule] = 1'b1;
        intake_vector[l].drop_first = 1'b1;
        if (!held_vec_valid[l]) begin
          intake_vector[l].mode = fresh_first[l].retracted ? WT_VEC_RETRACT : WT_VEC_ENQUEUE;
        end
      end
      intake_first[l] = wt_ord_first(intake_vector[l].rules);
    end
  end

  // EXPANDERS
  // Each lane turns one rule a cycle into a further-order entry or a log record, so the
  // line path never waits for the order stream.
  logic [WT_LANES-1:0] current_valid;
  wt_ord_vec_t [WT_LANES-1:0] current;
  logic [WT_LANES-1:0] unret_held;
  wt_ord_vec_t [WT_LANES-1:0] unret_q;
  wt_ord_vec_t [WT_LANES-1:0][Vectors-1:0] vectors;
  logic [WT_LANES-1:0][Vectors-1:0] vector_used;
  logic [WT_LANES-1:0][VectorW-1:0] vector_read;
  logic [WT_LANES-1:0][VectorW-1:0] vector_write;
  logic [WT_LANES-1:0][VectorW:0] vector_count;

  source_e [WT_LANES-1:0] source;
  wt_ord_vec_t [WT_LANES-1:0] work;
  wt_ord_vec_e [WT_LANES-1:0] work_mode;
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
        work[l]   = current[l];
      end else if (unret_held[l]) begin
        source[l] = SRC_UNRET;
        work[l]   = unret_q[l];
      end else if (vector_count[l] != '0) begin
        source[l] = SRC_VECTOR;
        work[l]   = vectors[l][vector_read[l]];
      end else if (fresh_vec_valid[l]) begin
        source[l] = SRC_INTAKE;
        work[l]   = intake_vector[l];
      end else begin
        source[l] = SRC_NONE;
        work[l]   = intake_vector[l];
      end
      work_mode[l] = work[l].mode;
      if ((work[l].mode == WT_VEC_ENQUEUE) && story_hit(work[l].story.story, verdict)) begin
        work_mode[l] = WT_VEC_RETRACT;
      end
      first_rule = wt_ord_first(work[l].rules);
      work_entry[l] = '{
          story: work[l].story,
          tod_trigger: work[l].tod_trigger,
          stamp: work[l].stamp,
          rule: wt_ord_index(first_rule),
          tmpl: wt_ord_pick_tmpl(first_rule, map_tmpl[work[l].story.bank]),
          oneshot: (first_rule & map_oneshot[work[l].story.bank]) != '0,
          first: 1'b0,
          retracted: work_mode[l] == WT_VEC_RETRACT
      };
      work_rest[l] = work[l].rules & ~first_rule;
      work_more[l] = (work_rest[l] != '0);
      enqueue_request[l] = (source[l] != SRC_NONE) && (work_mode[l] == WT_VEC_ENQUEUE) &&
          !work[l].drop_first;
      vector_pop[l] = (source[l] == SRC_VECTOR);
      vector_push[l] = fresh_vec_valid[l] && (source[l] != SRC_INTAKE) &&
          ((32'(vector_count[l]) < Vectors) || vector_pop[l]);

      // rearm for vectors a verdict retracts now
      if (current_valid[l] && (current[l].mode == WT_VEC_ENQUEUE) && story_hit(
              current[l].story.story, verdict
          )) begin
        vector_rearm = vector_rearm | (current[l].rules & map_oneshot[current[l].story.bank]);
      end
      for (int unsigned v = 0; v < Vectors; v++) begin
        if (vector_used[l][v] && (vectors[l][v].mode == WT_VEC_ENQUEUE) && story_hit(
                vectors[l][v].story.story, verdict
            )) begin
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
      wt_event_e kind;
      log_valid[l] = (source[l] != SRC_NONE) && !enqueue[l];
      case (work_mode[l])
        WT_VEC_RETRACT: kind = WT_EV_RETRACTED;
        WT_VEC_UNRETRACT: kind = WT_EV_UNRETRACTABLE;
        WT_VEC_ENQUEUE: kind = WT_EV_QUEUE_FULL;
        default: kind = WT_EV_QUEUE_FULL;
      endcase
      log_event[l] = wt_ord_event(kind, work_entry[l], '0, cycle, '0);

      overflow_valid[l] = fresh_vec_valid[l] && (source[l] != SRC_INTAKE) && !vector_push[l];
      overflow_event[l] = wt_ord_event(
        (intake_vector[l].mode == WT_VEC_RETRACT) ? WT_EV_RETRACTED : WT_EV_QUEUE_FULL,
        '{
            story: intake_vector[l].story,
            tod_trigger: intake_vector[l].tod_trigger,
            stamp: intake_vector[l].stamp,
            rule: wt_ord_index(intake_first[l]),
            tmpl: wt_ord_pick_tmpl(intake_first[l], map_tmpl[intake_vector[l].story.bank]),
            oneshot: 1'b0,
            first: 1'b0,
            retracted: 1'b0
        },
        '0,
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
      unret_held <= '0;
      unret_q <= '0;
      vectors <= '0;
      vector_used <= '0;
      vector_read <= '0;
      vector_write <= '0;
      vector_count <= '0;
    end else begin
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        for (int unsigned v = 0; v < Vectors; v++) begin
          if (story_hit(
                  vectors[l][v].story.story, verdict
              ) && (vectors[l][v].mode == WT_VEC_ENQUEUE)) begin
            vectors[l][v].mode <= WT_VEC_RETRACT;
          end
        end

        if (source[l] != SRC_NONE) begin
          current_valid[l] <= work_more[l];
          current[l] <= work[l];
          current[l].rules <= work_rest[l];
          current[l].mode <= work_mode[l];
          current[l].drop_first <= 1'b0;
        end

        if (source[l] == SRC_UNRET) begin
          unret_held[l] <= 1'b0;
        end
        if (unret_valid[l] && (!unret_held[l] || (source[l] == SRC_UNRET))) begin
          unret_held[l] <= 1'b1;
          unret_q[l] <= unret_vec[l];
        end

        if (vector_pop[l]) begin
          vector_used[l][vector_read[l]] <= 1'b0;
          vector_read[l] <= vector_read[l] + 1'b1;
        end
        if (vector_push[l]) begin
          vectors[l][vector_write[l]] <= intake_vector[l];
          vector_used[l][vector_write[l]] <= 1'b1;
          vector_write[l] <= vector_write[l] + 1'b1;
        end
        vector_count[l] <= vector_count[l] + (VectorW + 1)'(vector_push[l]) -
            (VectorW + 1)'(vector_pop[l]);
      end
    end
  end

  assign unret_lost = unret_valid & unret_held & ~{source[1] == SRC_UNRET, source[0] == SRC_UNRET};

  // BUSY
  always_comb begin
    busy = '0;
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (current_valid[l]) begin
        busy.rules[current[l].story.bank] = 1'b1;
        busy.tmpl[current[l].story.tver]  = 1'b1;
      end
      if (unret_held[l]) begin
        busy.rules[unret_q[l].story.bank] = 1'b1;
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
  a_vector_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (32'(vector_count[0]) <= Vectors) && (32'(vector_count[1]) <= Vectors))
  else $error("wt_ord_expand: fire vector buffer over its size");

endmodule
