// Queue side of the order unit: fire intake, expanders and the first and further order queues.
module wt_ord_queue
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type fire_t = wt_fire_t,
    parameter type story_t = wt_story_rec_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type twr_t = wt_twr_t
) (
    input logic clk,
    input logic rst_n,

    input fire_t     [WT_LANES-1:0] fire,
    input story_t    [WT_LANES-1:0] story,
    input verdict_t  [WT_LANES-1:0] verdict,
    input twr_t                     twr,
    input wt_ver_t                  ver,
    input wt_stamp_t                cycle,
    input wt_tod_t   [WT_LANES-1:0] hist_tod, // trigger ToD, one cycle after the fire

    // unretractable logs from the verdict side
    input  logic        [WT_LANES-1:0] unret_valid,
    input  wt_ord_vec_t [WT_LANES-1:0] unret_vec,
    output logic        [WT_LANES-1:0] unret_lost,

    // first orders
    output logic                         first_head_valid,
    output wt_ord_entry_t                first_head,
    output wt_ord_shape_t                first_head_shape,
    output logic          [WT_LANES-1:0] first_bypass_valid,
    output wt_ord_entry_t [WT_LANES-1:0] first_bypass,
    input  wt_ord_shape_t [WT_LANES-1:0] first_bypass_shape,
    input  wt_ord_take_e                 first_take,

    // further orders
    output logic          further_head_valid,
    output wt_ord_entry_t further_head,
    input  logic          further_pop,

    output logic      [WT_LANES-1:0] log_valid,
    output wt_event_t [WT_LANES-1:0] log_event,
    output logic      [WT_LANES-1:0] overflow_valid,
    output wt_event_t [WT_LANES-1:0] overflow_event,
    output logic      [WT_RULES-1:0] rearm,
    output wt_busy_t                 busy
);

  localparam int unsigned FirstShare = WT_ORD_FIRST_SHARE;
  localparam int unsigned FurtherShare = CFG.order_queue - WT_ORD_FIRST_SHARE;
  localparam int unsigned FirstW = $clog2(FirstShare);
  localparam int unsigned FurtherW = $clog2(FurtherShare);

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

  // New level of a queue, as a select among levels worked out from the register, so the
  // late write and pop decisions do not ripple through an adder.
  function automatic logic [FirstW:0] first_step(
      input logic [FirstW:0] level, input logic [WT_LANES-1:0] written, input logic popped);
    case ({
      popped, written
    })
      3'b001, 3'b010, 3'b111: return level + 1'b1;
      3'b011: return level + (FirstW + 1)'(2'd2);
      3'b100: return level - 1'b1;
      default: return level;
    endcase
  endfunction

  function automatic logic [FurtherW:0] further_step(
      input logic [FurtherW:0] level, input logic [WT_LANES-1:0] written, input logic popped);
    case ({
      popped, written
    })
      3'b001, 3'b010, 3'b111: return level + 1'b1;
      3'b011: return level + (FurtherW + 1)'(2'd2);
      3'b100: return level - 1'b1;
      default: return level;
    endcase
  endfunction

  function automatic logic [FirstW-1:0] first_next(input logic [FirstW-1:0] index);
    return (32'(index) == FirstShare - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [FurtherW-1:0] further_next(input logic [FurtherW-1:0] index);
    return (32'(index) == FurtherShare - 1) ? '0 : index + 1'b1;
  endfunction

  // BLOCKS
  logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl;
  logic [1:0][WT_RULES-1:0] map_oneshot;
  logic [WT_LANES-1:0] held_first_valid;
  wt_ord_entry_t [WT_LANES-1:0] fresh_first;
  logic [WT_LANES-1:0] held_vec_valid;
  wt_ord_vec_t [WT_LANES-1:0] fresh_vec;
  logic [WT_LANES-1:0] first_share_full;
  logic [FurtherW:0] further_count;
  logic [WT_LANES-1:0] enqueue;
  wt_ord_entry_t [WT_LANES-1:0] enqueue_entry;
  wt_rule_set_t intake_rearm;
  wt_rule_set_t expand_rearm;
  wt_busy_t intake_busy;
  wt_busy_t expand_busy;

  wt_ord_map #(
      .CFG  (CFG),
      .twr_t(twr_t)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .twr(twr),
      .ver(ver),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot)
  );

  wt_ord_intake #(
      .fire_t(fire_t),
      .story_t(story_t),
      .verdict_t(verdict_t)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .fire(fire),
      .story(story),
      .verdict(verdict),
      .hist_tod(hist_tod),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot),
      .held_first_valid(held_first_valid),
      .fresh_first(fresh_first),
      .held_vec_valid(held_vec_valid),
      .fresh_vec(fresh_vec),
      .rearm(intake_rearm),
      .busy(intake_busy)
  );

  wt_ord_expand #(
      .CFG(CFG),
      .verdict_t(verdict_t)
  ) u_expand (
      .clk(clk),
      .rst_n(rst_n),
      .verdict(verdict),
      .cycle(cycle),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot),
      .fresh_first(fresh_first),
      .held_vec_valid(held_vec_valid),
      .fresh_vec(fresh_vec),
      .first_share_full(first_share_full),
      .unret_valid(unret_valid),
      .unret_vec(unret_vec),
      .unret_lost(unret_lost),
      .further_count(further_count),
      .enqueue(enqueue),
      .enqueue_entry(enqueue_entry),
      .log_valid(log_valid),
      .log_event(log_event),
      .overflow_valid(overflow_valid),
      .overflow_event(overflow_event),
      .rearm(expand_rearm),
      .busy(expand_busy)
  );

  // FIRST ORDER QUEUE
  // A held first order is taken past the queue only while the queue is empty, so whether
  // it finds its share full depends on the queue level alone and not on the start decision.
  // Both queues write the candidate entries into the free slots at the write index in every
  // cycle and let the late decision set only the used bits, so the decision does not have
  // to reach the enables of every entry bit. A free slot is never read as an entry.
  wt_ord_entry_t [FirstShare-1:0] first_entries;
  wt_ord_shape_t [FirstShare-1:0] first_shapes;  // descriptor at the held stage
  logic [FirstShare-1:0] first_used;
  logic [FirstW-1:0] first_read;
  logic [FirstW-1:0] first_write_index;
  logic [FirstW:0] first_count;
  logic [WT_LANES-1:0] first_write;
  logic first_pop;
  wt_rule_set_t first_rearm;

  always_comb begin
    first_write[0] = held_first_valid[0] && (first_take != WT_TAKE_BYPASS_A) &&
        (32'(first_count) < FirstShare);
    first_write[1] = held_first_valid[1] && (first_take != WT_TAKE_BYPASS_B) &&
        (32'(first_count) + 32'(held_first_valid[0] && (32'(first_count) < FirstShare)) <
         FirstShare);
    first_share_full[0] = held_first_valid[0] && (32'(first_count) >= FirstShare);
    first_share_full[1] = held_first_valid[1] &&
        (32'(first_count) + 32'(held_first_valid[0] && (32'(first_count) < FirstShare)) >=
         FirstShare);
  end

  assign first_bypass_valid = held_first_valid;
  assign first_bypass = fresh_first;
  assign first_pop = (first_take == WT_TAKE_HEAD);
  assign first_head_valid = (first_count != '0);
  assign first_head = first_entries[first_read];
  assign first_head_shape = first_shapes[first_read];

  always_comb begin
    first_rearm = '0;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      if (first_used[i] && !first_entries[i].retracted && first_entries[i].oneshot && story_hit(
              first_entries[i].story.story, verdict
          )) begin
        first_rearm[first_entries[i].rule] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_entries <= '0;
      first_shapes <= '0;
      first_used <= '0;
      first_read <= '0;
      first_write_index <= '0;
      first_count <= '0;
    end else begin
      logic [FirstW-1:0] index;
      for (int unsigned i = 0; i < FirstShare; i++) begin
        if (story_hit(first_entries[i].story.story, verdict)) begin
          first_entries[i].retracted <= 1'b1;
        end
      end
      if (first_pop) begin
        first_used[first_read] <= 1'b0;
        first_read <= first_next(first_read);
      end
      for (int unsigned i = 0; i < FirstShare; i++) begin
        if (!first_used[i] && (32'(first_write_index) == i)) begin
          first_entries[i] <= first_write[0] ? fresh_first[0] : fresh_first[1];
          first_shapes[i]  <= first_write[0] ? first_bypass_shape[0] : first_bypass_shape[1];
        end
        if (!first_used[i] && (32'(first_next(first_write_index)) == i)) begin
          first_entries[i] <= fresh_first[1];
          first_shapes[i]  <= first_bypass_shape[1];
        end
      end
      index = first_write_index;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (first_write[l]) begin
          first_used[index] <= 1'b1;
          index = first_next(index);
        end
      end
      first_write_index <= index;
      first_count <= first_step(first_count, first_write, first_pop);
    end
  end

  // FURTHER ORDER QUEUE
  wt_ord_entry_t [FurtherShare-1:0] further_entries;
  logic [FurtherShare-1:0] further_used;
  logic [FurtherW-1:0] further_read;
  logic [FurtherW-1:0] further_write_index;
  wt_rule_set_t further_rearm;

  assign further_head_valid = (further_count != '0);
  assign further_head = further_entries[further_read];

  always_comb begin
    further_rearm = '0;
    for (int unsigned i = 0; i < FurtherShare; i++) begin
      if (further_used[i] && !further_entries[i].retracted && further_entries[i].oneshot &&
          story_hit(
              further_entries[i].story.story, verdict
          )) begin
        further_rearm[further_entries[i].rule] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      further_entries <= '0;
      further_used <= '0;
      further_read <= '0;
      further_write_index <= '0;
      further_count <= '0;
    end else begin
      logic [FurtherW-1:0] index;
      for (int unsigned i = 0; i < FurtherShare; i++) begin
        if (story_hit(further_entries[i].story.story, verdict)) begin
          further_entries[i].retracted <= 1'b1;
        end
      end
      if (further_pop) begin
        further_used[further_read] <= 1'b0;
        further_read <= further_next(further_read);
      end
      for (int unsigned i = 0; i < FurtherShare; i++) begin
        if (!further_used[i] && (32'(further_write_index) == i)) begin
          further_entries[i] <= enqueue[0] ? enqueue_entry[0] : enqueue_entry[1];
        end
        if (!further_used[i] && (32'(further_next(further_write_index)) == i)) begin
          further_entries[i] <= enqueue_entry[1];
        end
      end
      index = further_write_index;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (enqueue[l]) begin
          further_used[index] <= 1'b1;
          index = further_next(index);
        end
      end
      further_write_index <= index;
      further_count <= further_step(further_count, enqueue, further_pop);
    end
  end

  // REARM AND BUSY
  assign rearm = intake_rearm | first_rearm | expand_rearm | further_rearm;

  always_comb begin
    busy = intake_busy | expand_busy;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      if (first_used[i]) begin
        busy.tmpl[first_entries[i].story.tver] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < FurtherShare; i++) begin
      if (further_used[i]) begin
        busy.tmpl[further_entries[i].story.tver] = 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_first_share :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (32'(first_count) <= FirstShare))
  else $error("wt_ord_queue: first order queue over its share");

  a_further_share :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (32'(further_count) <= FurtherShare))
  else $error("wt_ord_queue: further order queue over its share");

  a_first_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (unsigned'($countones(
      first_used
  )) == 32'(first_count)))
  else $error("wt_ord_queue: first order queue count and entries disagree");

  a_further_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (unsigned'($countones(
      further_used
  )) == 32'(further_count)))
  else $error("wt_ord_queue: further order queue count and entries disagree");

  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) (first_take == WT_TAKE_HEAD) |-> first_head_valid)
  else $error("wt_ord_queue: first order taken from an empty queue");

  a_take_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((first_take == WT_TAKE_BYPASS_A) |-> held_first_valid[0] && (first_count == '0)) and
      ((first_take == WT_TAKE_BYPASS_B) |-> held_first_valid[1] && (first_count == '0)))
  else $error("wt_ord_queue: first order taken past a queue that is not empty");

  a_further_pop :
  assert property (@(posedge clk) disable iff (!rst_n) further_pop |-> further_head_valid)
  else $error("wt_ord_queue: further order popped from an empty queue");

endmodule
