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
    input logic      [WT_LANES-1:0] fire_ahead_valid,  // at the unit's port, a cycle before fire
    input wt_story_t [WT_LANES-1:0] fire_ahead_story,
    input story_t    [WT_LANES-1:0] story,
    input verdict_t  [WT_LANES-1:0] verdict,
    input twr_t                     twr,
    input wt_ver_t                  ver,
    input wt_stamp_t                cycle,
    input wt_story_t                newest,
    input wt_tod_t   [WT_LANES-1:0] hist_tod, // trigger ToD, two cycles after the fire

    // a first order is due one slot after the slot picked for now
    output logic first_soon,

    // first orders
    output logic                         first_head_valid,
    output wt_ord_entry_t                first_head,
    output wt_ord_shape_t                first_head_shape,
    output wt_story_t     [         1:0] first_head_story,  // copies for the pick's lookups
    output logic          [WT_LANES-1:0] first_bypass_valid,
    output wt_ord_entry_t [WT_LANES-1:0] first_bypass,
    input  wt_ord_shape_t [WT_LANES-1:0] first_bypass_shape,
    input  wt_ord_take_e                 first_take,

    // further orders; an order created now is offered while the queue is empty
    output logic          further_head_valid,
    output wt_ord_entry_t further_head,
    output wt_story_t     [1:0] further_head_story,
    input  logic          further_pop,
    output logic          further_new_valid,
    output logic          further_new_lane,  // lane B made the new order
    output wt_ord_entry_t [WT_LANES-1:0] further_lane_new,  // orders each expander makes now
    input  logic          further_take_new,

    output logic      [WT_LANES-1:0] log_valid,
    output wt_event_t [WT_LANES-1:0] log_event,
    output logic      [WT_LANES-1:0] log_pending,
    output logic      [WT_LANES-1:0] overflow_valid,
    output wt_event_t [WT_LANES-1:0] overflow_event,
    output logic      [WT_LANES-1:0] full_valid,
    output wt_event_t [WT_LANES-1:0] full_event,
    output logic                     stale_valid,   // stale head dropped, first orders
    output wt_event_t                stale_event,
    output logic                     stale_further_valid,
    output wt_event_t                stale_further_event,
    output logic      [WT_RULES-1:0] rearm,
    output wt_busy_t                 busy  // of the next cycle
);

  localparam int unsigned FirstShare = WT_ORD_FIRST_SHARE;
  localparam int unsigned FurtherShare = CFG.order_queue - WT_ORD_FIRST_SHARE;
  localparam int unsigned FirstW = $clog2(FirstShare);
  localparam int unsigned FurtherW = $clog2(FurtherShare);
  localparam int unsigned FurtherSlots = 1 << FurtherW;  // entries past the share stay unused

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
  // late write and pop decisions do not ripple through an adder. The levels are nets with
  // keep, because synthesis otherwise moves the adder behind the select.
  function automatic logic [FurtherW:0] level_step(
      input logic [FurtherW:0] level, input logic [FurtherW:0] up, input logic [FurtherW:0] up2,
      input logic [FurtherW:0] down, input logic [WT_LANES-1:0] written, input logic popped);
    case ({
      popped, written
    })
      3'b001, 3'b010, 3'b111: return up;
      3'b011: return up2;
      3'b100: return down;
      default: return level;
    endcase
  endfunction

  function automatic logic [FurtherW-1:0] further_next(input logic [FurtherW-1:0] index);
    return (32'(index) == FurtherShare - 1) ? '0 : index + 1'b1;
  endfunction

  // Heads are read through one-hot copies of the read indexes, as an AND-OR and not a
  // decoded index, because the head feeds the checks of the order pick.
  function automatic wt_ord_entry_t first_pick(input wt_ord_entry_t [FirstShare-1:0] entries,
                                               input logic [FirstShare-1:0] onehot);
    wt_ord_entry_t value;
    value = '0;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      value = value | (entries[i] & {$bits(wt_ord_entry_t){onehot[i]}});
    end
    return value;
  endfunction

  function automatic wt_ord_shape_t shape_pick(input wt_ord_shape_t [FirstShare-1:0] shapes,
                                               input logic [FirstShare-1:0] onehot);
    wt_ord_shape_t value;
    value = '0;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      value = value | (shapes[i] & {$bits(wt_ord_shape_t){onehot[i]}});
    end
    return value;
  endfunction

  function automatic wt_ord_entry_t further_pick(
      input wt_ord_entry_t [FurtherSlots-1:0] entries, input logic [FurtherShare-1:0] onehot);
    wt_ord_entry_t value;
    value = '0;
    for (int unsigned i = 0; i < FurtherShare; i++) begin
      value = value | (entries[i] & {$bits(wt_ord_entry_t){onehot[i]}});
    end
    return value;
  endfunction

  // Trigger ToD and verdict of this cycle, as every waiting entry takes them
  function automatic wt_ord_entry_t entry_update(input wt_ord_entry_t entry,
                                                 input wt_tod_t [WT_LANES-1:0] history,
                                                 input verdict_t [WT_LANES-1:0] v,
                                                 input wt_story_t newest_now);
    wt_ord_entry_t updated;
    updated = entry;
    if (entry.tod_pending) begin
      updated.tod_trigger = history[entry.story.lane];
      updated.tod_pending = 1'b0;
    end
    if (!wt_ord_stale(entry.story.story, newest_now) && story_hit(entry.story.story, v)) begin
      updated.retracted = 1'b1;
    end
    return updated;
  endfunction

  // BLOCKS
  logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl;
  logic [1:0][WT_RULES-1:0] map_oneshot;
  logic [WT_LANES-1:0] held_first_valid;
  wt_ord_entry_t [WT_LANES-1:0] fresh_first;
  logic [WT_LANES-1:0] held_vec_valid;
  wt_ord_vec_t [WT_LANES-1:0] fresh_vec;
  logic [WT_LANES-1:0][WT_RULE_W-1:0] fresh_rule;
  logic [WT_LANES-1:0] next_vec_valid;
  wt_ord_vec_t [WT_LANES-1:0] next_vec;
  wt_ord_split_t [WT_LANES-1:0] next_split;
  logic [FirstW:0] first_count;
  logic [FurtherW:0] further_count;
  logic [WT_LANES-1:0] enqueue;
  wt_ord_entry_t [WT_LANES-1:0] enqueue_entry;
  logic intake_soon;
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
      .fire_ahead_valid(fire_ahead_valid),
      .fire_ahead_story(fire_ahead_story),
      .story(story),
      .verdict(verdict),
      .cycle(cycle),
      .newest(newest),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot),
      .first_count(first_count),
      .first_soon(intake_soon),
      .held_first_valid(held_first_valid),
      .fresh_first(fresh_first),
      .held_vec_valid(held_vec_valid),
      .fresh_vec(fresh_vec),
      .fresh_rule(fresh_rule),
      .next_vec_valid(next_vec_valid),
      .next_vec(next_vec),
      .next_split(next_split),
      .full_valid(full_valid),
      .full_event(full_event),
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
      .newest(newest),
      .hist_tod(hist_tod),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot),
      .held_vec_valid(held_vec_valid),
      .fresh_vec(fresh_vec),
      .fresh_rule(fresh_rule),
      .next_vec_valid(next_vec_valid),
      .next_vec(next_vec),
      .next_split(next_split),
      .further_count(further_count),
      .enqueue(enqueue),
      .enqueue_entry(enqueue_entry),
      .log_valid(log_valid),
      .log_event(log_event),
      .log_pending(log_pending),
      .overflow_valid(overflow_valid),
      .overflow_event(overflow_event),
      .rearm(expand_rearm),
      .busy(expand_busy)
  );

  // FIRST ORDER QUEUE
  // A held first order is taken past the queue only while the queue is empty. The intake
  // creates a first order only when the share has room, so a held order always finds a
  // free entry. Both queues write the candidate entries into the free slots at the write
  // index in every cycle and let the late decision set only the used bits, so the decision
  // does not have to reach the enables of every entry bit. A free slot is never read as an
  // entry.
  wt_ord_entry_t [FirstShare-1:0] first_entries;
  wt_ord_shape_t [FirstShare-1:0] first_shapes;  // descriptor at the held stage
  logic [FirstShare-1:0] first_used;
  logic [FirstW-1:0] first_read;
  logic [FirstShare-1:0] first_head_select;  // one-hot copy of first_read
  wt_ord_entry_t first_head_q;  // entry at first_read
  // The story number of each head drives the count and cap lookups of the pick, so each
  // lookup has a copy of its own. They carry keep, because synthesis joins equal registers.
  (* keep *) wt_story_t [1:0] first_story_copy;
  wt_ord_shape_t first_head_shape_q;
  wt_ord_entry_t first_written;  // entry written at the write index now, one select for all
  wt_ord_shape_t first_written_shape;
  wt_ord_entry_t first_stay;  // head of the next cycle if the head stays
  wt_ord_shape_t first_stay_shape;
  wt_ord_entry_t first_advance;  // and if it leaves
  wt_ord_shape_t first_advance_shape;
  logic [FirstW-1:0] first_write_index;
  logic [FirstW-1:0] first_write_second;  // entry after the write index, for lane B
  logic [WT_LANES-1:0] first_write;
  logic first_pop;
  logic first_stale_pop;
  logic first_leave;
  wt_rule_set_t first_rearm;
  (* keep *) logic [FirstW:0] first_up;
  (* keep *) logic [FirstW:0] first_up2;
  (* keep *) logic [FirstW:0] first_down;

  always_comb begin
    first_write[0] = held_first_valid[0] && (first_take != WT_TAKE_BYPASS_A);
    first_write[1] = held_first_valid[1] && (first_take != WT_TAKE_BYPASS_B);
  end

  assign first_write_second = first_write_index + 1'b1;
  assign first_up = first_count + 1'b1;
  assign first_up2 = first_count + (FirstW + 1)'(2'd2);
  assign first_down = first_count - 1'b1;
  assign first_bypass_valid = held_first_valid;
  assign first_bypass = fresh_first;
  assign first_head_valid = (first_count != '0);
  assign first_head = wt_ord_resolve(first_head_q, hist_tod);
  assign first_head_shape = first_head_shape_q;
  assign first_head_story = first_story_copy;

  // A stale head leaves in a cycle in which the pick does not take it.
  assign first_stale_pop = first_head_valid && (first_take != WT_TAKE_HEAD) &&
      wt_ord_stale(first_head.story.story, newest);
  assign first_pop = (first_take == WT_TAKE_HEAD);
  assign first_leave = first_pop || first_stale_pop;
  assign stale_valid = first_stale_pop;
  assign stale_event = wt_ord_event(WT_EV_QUEUE_FULL, first_head, cycle, '0);

  assign first_soon = intake_soon || (first_head_valid &&
      (wt_ord_diff(cycle, first_head.stamp, wt_stamp_t'(WT_N - 3)) == '0));

  always_comb begin
    first_rearm = '0;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      if (first_used[i] && !first_entries[i].retracted && first_entries[i].oneshot &&
          !wt_ord_stale(first_entries[i].story.story, newest) && story_hit(
              first_entries[i].story.story, verdict
          )) begin
        first_rearm[first_entries[i].rule] = 1'b1;
      end
    end
  end

  // NEXT FIRST HEAD
  // The head is a register of its own, loaded with the entry that the read index will
  // point at in the next cycle, so that the pick starts from a register and not from an
  // indexed read. Both possible heads are read from the entries, and the late leave and
  // take only select between them. An empty queue, or one whose only entry leaves, gets
  // the entry written now.
  always_comb begin
    logic [FirstShare-1:0] after_head;  // one-hot copy of first_read + 1
    after_head = {first_head_select[FirstShare-2:0], first_head_select[FirstShare-1]};
    first_written = first_write[0] ? fresh_first[0] : fresh_first[1];
    first_written_shape = first_write[0] ? first_bypass_shape[0] : first_bypass_shape[1];
    if (first_count != '0) begin
      first_stay = entry_update(first_pick(first_entries, first_head_select), hist_tod, verdict,
                                newest);
      first_stay_shape = shape_pick(first_shapes, first_head_select);
    end else begin
      first_stay = first_written;
      first_stay_shape = first_written_shape;
    end
    if ((first_used & after_head) != '0) begin
      first_advance = entry_update(first_pick(first_entries, after_head), hist_tod, verdict,
                                   newest);
      first_advance_shape = shape_pick(first_shapes, after_head);
    end else begin
      first_advance = first_written;
      first_advance_shape = first_written_shape;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_head_q <= '0;
      first_head_shape_q <= '0;
      first_story_copy <= '0;
    end else begin
      first_head_q <= first_leave ? first_advance : first_stay;
      for (int unsigned c = 0; c < 2; c++) begin
        first_story_copy[c] <= first_leave ? first_advance.story.story : first_stay.story.story;
      end
      first_head_shape_q <= first_leave ? first_advance_shape : first_stay_shape;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_entries <= '0;
      first_shapes <= '0;
      first_used <= '0;
      first_read <= '0;
      first_head_select <= (FirstShare)'(1);
      first_write_index <= '0;
      first_count <= '0;
    end else begin
      logic [FirstW-1:0] index;
      for (int unsigned i = 0; i < FirstShare; i++) begin
        if (first_entries[i].tod_pending) begin
          first_entries[i].tod_trigger <= hist_tod[first_entries[i].story.lane];
          first_entries[i].tod_pending <= 1'b0;
        end
        if (!wt_ord_stale(first_entries[i].story.story, newest) &&
            story_hit(first_entries[i].story.story, verdict)) begin
          first_entries[i].retracted <= 1'b1;
        end
      end
      if (first_leave) begin
        first_used[first_read] <= 1'b0;
        first_read <= first_read + 1'b1;
        first_head_select <= {first_head_select[FirstShare-2:0], first_head_select[FirstShare-1]};
      end
      for (int unsigned i = 0; i < FirstShare; i++) begin
        if (!first_used[i] && (32'(first_write_index) == i)) begin
          first_entries[i] <= first_written;
          first_shapes[i]  <= first_written_shape;
        end
        if (!first_used[i] && (32'(first_write_second) == i)) begin
          first_entries[i] <= fresh_first[1];
          first_shapes[i]  <= first_bypass_shape[1];
        end
      end
      index = first_write_index;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (first_write[l]) begin
          first_used[index] <= 1'b1;
          index = index + 1'b1;
        end
      end
      first_write_index <= index;
      first_count <= (FirstW + 1)'(level_step(
          (FurtherW + 1)'(first_count),
          (FurtherW + 1)'(first_up),
          (FurtherW + 1)'(first_up2),
          (FurtherW + 1)'(first_down),
          first_write,
          first_leave
      ));
    end
  end

  // FURTHER ORDER QUEUE
  // The share is not a power of two, so the ring indexes a power-of-two array whose top
  // entries are never written.
  wt_ord_entry_t [FurtherSlots-1:0] further_entries;
  logic [FurtherSlots-1:0] further_used;
  logic [FurtherW-1:0] further_read;
  logic [FurtherShare-1:0] further_head_select;  // one-hot copy of further_read
  wt_ord_entry_t further_head_q;  // entry at further_read
  (* keep *) wt_story_t [1:0] further_story_copy;
  wt_ord_entry_t further_written;
  wt_ord_entry_t further_stay;
  wt_ord_entry_t further_advance;
  logic [FurtherW-1:0] further_write_index;
  logic [WT_LANES-1:0] further_write;
  logic further_stale_pop;
  logic further_leave;
  wt_rule_set_t further_rearm;
  (* keep *) logic [FurtherW:0] further_up;
  (* keep *) logic [FurtherW:0] further_up2;
  (* keep *) logic [FurtherW:0] further_down;

  assign further_head_valid = (further_count != '0);
  assign further_up = further_count + 1'b1;
  assign further_up2 = further_count + (FurtherW + 1)'(2'd2);
  assign further_down = further_count - 1'b1;
  assign further_head = wt_ord_resolve(further_head_q, hist_tod);
  assign further_head_story = further_story_copy;

  // The oldest order created now, offered to the start decision while the queue is empty
  assign further_new_valid = !further_head_valid && (enqueue != '0);
  assign further_new_lane = !enqueue[0];
  assign further_lane_new = enqueue_entry;
  assign further_write[0] = enqueue[0] && !further_take_new;
  assign further_write[1] = enqueue[1] && !(further_take_new && !enqueue[0]);

  assign further_stale_pop = further_head_valid && !further_pop &&
      wt_ord_stale(further_head.story.story, newest);
  assign further_leave = further_pop || further_stale_pop;
  assign stale_further_valid = further_stale_pop;
  assign stale_further_event = wt_ord_event(WT_EV_QUEUE_FULL, further_head, cycle, '0);

  always_comb begin
    further_rearm = '0;
    for (int unsigned i = 0; i < FurtherShare; i++) begin
      if (further_used[i] && !further_entries[i].retracted && further_entries[i].oneshot &&
          !wt_ord_stale(further_entries[i].story.story, newest) &&
          story_hit(
              further_entries[i].story.story, verdict
          )) begin
        further_rearm[further_entries[i].rule] = 1'b1;
      end
    end
  end

  // NEXT FURTHER HEAD
  // Loaded as the first-order head is
  always_comb begin
    logic [FurtherShare-1:0] after_head;
    after_head = {further_head_select[FurtherShare-2:0], further_head_select[FurtherShare-1]};
    further_written = further_write[0] ? enqueue_entry[0] : enqueue_entry[1];
    if (further_count != '0) begin
      further_stay = entry_update(further_pick(further_entries, further_head_select), hist_tod,
                                  verdict, newest);
    end else begin
      further_stay = further_written;
    end
    if ((further_used[FurtherShare-1:0] & after_head) != '0) begin
      further_advance = entry_update(further_pick(further_entries, after_head), hist_tod,
                                     verdict, newest);
    end else begin
      further_advance = further_written;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      further_head_q <= '0;
      further_story_copy <= '0;
    end else begin
      further_head_q <= further_leave ? further_advance : further_stay;
      for (int unsigned c = 0; c < 2; c++) begin
        further_story_copy[c] <= further_leave ? further_advance.story.story :
            further_stay.story.story;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < FurtherSlots; i++) begin
        further_entries[i] <= '0;
      end
      further_used <= '0;
      further_read <= '0;
      further_head_select <= (FurtherShare)'(1);
      further_write_index <= '0;
      further_count <= '0;
    end else begin
      logic [FurtherW-1:0] index;
      for (int unsigned i = 0; i < FurtherShare; i++) begin
        if (further_entries[i].tod_pending) begin
          further_entries[i].tod_trigger <= hist_tod[further_entries[i].story.lane];
          further_entries[i].tod_pending <= 1'b0;
        end
        if (!wt_ord_stale(further_entries[i].story.story, newest) &&
            story_hit(further_entries[i].story.story, verdict)) begin
          further_entries[i].retracted <= 1'b1;
        end
      end
      if (further_leave) begin
        further_used[further_read] <= 1'b0;
        further_read <= further_next(further_read);
        further_head_select <= {
          further_head_select[FurtherShare-2:0], further_head_select[FurtherShare-1]
        };
      end
      for (int unsigned i = 0; i < FurtherShare; i++) begin
        if (!further_used[i] && (32'(further_write_index) == i)) begin
          further_entries[i] <= further_written;
        end
        if (!further_used[i] && (32'(further_next(further_write_index)) == i)) begin
          further_entries[i] <= enqueue_entry[1];
        end
      end
      index = further_write_index;
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        if (further_write[l]) begin
          further_used[index] <= 1'b1;
          index = further_next(index);
        end
      end
      further_write_index <= index;
      further_count <= level_step(
          further_count, further_up, further_up2, further_down, further_write, further_leave
      );
    end
  end

  // REARM AND BUSY
  assign rearm = intake_rearm | first_rearm | expand_rearm | further_rearm;

  // Busy is that of the next cycle, as in the intake and the expander. An entry that leaves
  // is free, and each lane that writes adds the entry it writes.
  wt_busy_t queue_busy;
  wt_busy_t busy_now;  // busy of this cycle, for the check

  always_comb begin
    queue_busy = '0;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      if (first_used[i] && !(first_leave && first_head_select[i])) begin
        queue_busy.tmpl[first_entries[i].story.tver] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < FurtherShare; i++) begin
      if (further_used[i] && !(further_leave && further_head_select[i])) begin
        queue_busy.tmpl[further_entries[i].story.tver] = 1'b1;
      end
    end
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      if (first_write[l]) begin
        queue_busy.tmpl[fresh_first[l].story.tver] = 1'b1;
      end
      if (further_write[l]) begin
        queue_busy.tmpl[enqueue_entry[l].story.tver] = 1'b1;
      end
    end
    busy = intake_busy | expand_busy | queue_busy;
  end

  always_comb begin
    busy_now = '0;
    for (int unsigned i = 0; i < FirstShare; i++) begin
      if (first_used[i]) begin
        busy_now.tmpl[first_entries[i].story.tver] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < FurtherShare; i++) begin
      if (further_used[i]) begin
        busy_now.tmpl[further_entries[i].story.tver] = 1'b1;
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

  a_further_range :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (32'(further_read) < FurtherShare) && (32'(further_write_index) < FurtherShare) &&
      (further_used[FurtherSlots-1:FurtherShare] == '0))
  else $error("wt_ord_queue: further order ring outside its share");

  // Each property below is one implication, because Verilator does not apply disable iff to
  // implications joined by and, which then fire on the power-up state while reset is held.
  a_first_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_write[0] |-> !first_used[first_write_index] &&
      !(first_write[1] && first_used[first_write_second]))
  else $error("wt_ord_queue: first order written over a waiting one");

  a_first_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_write[0] && first_write[1] |=> first_entries[$past(first_write_second)] == $past(fresh_first[1]))
  else $error("wt_ord_queue: lane B's first order not written into its entry");

  a_further_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      further_write[0] |-> !further_used[further_write_index])
  else $error("wt_ord_queue: further order written over a waiting one");

  a_head_select :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (first_head_select == (FirstShare)'(1) << first_read) &&
      (further_head_select == (FurtherShare)'(1) << further_read))
  else $error("wt_ord_queue: one-hot head select and read index disagree");

  a_first_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) first_head_valid |->
      (first_head_q == first_entries[first_read]) && (first_head_shape_q == first_shapes[first_read]))
  else $error("wt_ord_queue: first order head register differs from the entry at the read index");

  a_soon_plain :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (wt_ord_diff(cycle, first_head.stamp, wt_stamp_t'(WT_N - 3)) == '0) ==
      (first_head.stamp + wt_stamp_t'(WT_N) == cycle + wt_stamp_t'(3)))
  else $error("wt_ord_queue: due test of the first head differs from a plain sum");

  a_story_copies :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (first_story_copy[0] == first_head_q.story.story) &&
      (first_story_copy[1] == first_head_q.story.story) &&
      (further_story_copy[0] == further_head_q.story.story) &&
      (further_story_copy[1] == further_head_q.story.story))
  else $error("wt_ord_queue: copy of a head story number differs from its head");

  a_further_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) further_head_valid |->
      further_head_q == further_entries[further_read])
  else $error("wt_ord_queue: further order head register differs from the entry at the read index");

  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) (first_take == WT_TAKE_HEAD) |-> first_head_valid)
  else $error("wt_ord_queue: first order taken from an empty queue");

  a_take_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      ((first_take != WT_TAKE_BYPASS_A) || held_first_valid[0] && (first_count == '0)) &&
      ((first_take != WT_TAKE_BYPASS_B) || held_first_valid[1] && (first_count == '0)))
  else $error("wt_ord_queue: first order taken past a queue that is not empty");

  a_further_pop :
  assert property (@(posedge clk) disable iff (!rst_n) further_pop |-> further_head_valid)
  else $error("wt_ord_queue: further order popped from an empty queue");

  // The intake and the expander check their own part.
  a_busy_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> busy_now == $past(queue_busy))
  else $error("wt_ord_queue: busy of the next cycle differs from the entries");

  a_further_take_new :
  assert property (@(posedge clk) disable iff (!rst_n) further_take_new |-> further_new_valid)
  else $error("wt_ord_queue: further order taken past a queue that is not empty");

endmodule
