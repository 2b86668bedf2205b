// Order unit: queues fired rules, sends patched templates and answers FCS verdicts.
module wt_ord
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type fire_t = wt_fire_t,
    parameter type story_t = wt_story_rec_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type decide_t = wt_decide_t,
    parameter type twr_t = wt_twr_t,
    parameter type settings_t = wt_settings_t,
    parameter type event_req_t = wt_event_req_t
) (
    input logic clk,
    input logic rst_n,

    input fire_t     [WT_LANES-1:0] fire,
    input story_t    [WT_LANES-1:0] story,
    input verdict_t  [WT_LANES-1:0] verdict,
    input twr_t                     twr,
    input wt_ver_t                  ver,
    input settings_t                settings,

    input logic kill_pin,   // asynchronous
    input logic kill_set,
    input logic kill_clear,

    input  logic                     second_tick,
    input  wt_stamp_t                cycle,
    input  wt_tod_t                  tod_sampled,
    output wt_stamp_t [WT_LANES-1:0] hist_stamp,
    input  wt_tod_t   [WT_LANES-1:0] hist_tod,

    output logic [63:0] ord_tdata,
    output logic [ 7:0] ord_tkeep,
    output logic        ord_tvalid,
    output logic        ord_tlast,
    output logic        ord_tuser,
    input  logic        ord_tready,

    output decide_t    [   WT_LANES-1:0]      decide,
    output logic       [   WT_RULES-1:0]      rearm,
    output logic                              kill_active,
    output event_req_t                        event_out,
    output wt_busy_t                          busy,
    output logic       [WT_COUNTERS-1:0][1:0] count
);

  localparam int unsigned Sources = 14;
  localparam int unsigned Events = WT_ORD_EVENTS;
  localparam int unsigned EventW = $clog2(Events);
  localparam int unsigned CarryW = 6;
  localparam logic [CarryW-1:0] CarryLimit = 48;

  // KILL
  logic kill_sync;
  logic kill_q;
  logic kill_now;

  wt_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_kill_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(kill_pin),
      .q(kill_sync)
  );

  // A set and a clear in one cycle leave the kill on. Picks see the kill a cycle before
  // the orders being sent are cut, so that both act on slot k+4.
  assign kill_now = kill_q || kill_sync || kill_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= kill_sync || kill_set || (kill_q && !kill_clear);
    end
  end

  assign kill_active = kill_q;

  // PORT REGISTERS
  // The fire is registered at the port, because its story drives the fired and bad-story
  // lookups over wide fan-out, and the unit's latency counts this cycle. The queue and the
  // stream take the cycle count from registers loaded with cycle + 1, which equal cycle on the
  // free-running count and arrive early. The stream has a copy of its own for the due compares
  // of the start decision, which carries keep, because synthesis joins equal registers.
  fire_t [WT_LANES-1:0] fire_q;
  logic [WT_LANES-1:0] fire_valid;
  wt_story_t [WT_LANES-1:0] fire_story;
  wt_stamp_t cycle_q;
  (* keep *) wt_stamp_t cycle_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q  <= '0;
      cycle_q <= '0;
      cycle_stream_q <= '0;
    end else begin
      fire_q  <= fire;
      cycle_q <= cycle + 1'b1;
      cycle_stream_q <= cycle + 1'b1;
    end
  end

  // The story table of the intake is read with the fire at the port.
  always_comb begin
    for (int unsigned l = 0; l < WT_LANES; l++) begin
      fire_valid[l] = fire[l].valid;
      fire_story[l] = fire[l].story;
    end
  end

  // The stamp leaves through a register, so no path runs from a port to a port, and the
  // trigger ToD comes back two cycles after the registered fire.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_stamp <= '0;
    end else begin
      for (int unsigned l = 0; l < WT_LANES; l++) begin
        hist_stamp[l] <= fire_q[l].stamp;
      end
    end
  end

  // NEWEST STORY
  // Lane B's story number is the later one when both lanes start a story in a cycle.
  wt_story_t newest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest <= '0;
    end else if (story[1].valid) begin
      newest <= story[1].story;
    end else if (story[0].valid) begin
      newest <= story[0].story;
    end
  end

  // BLOCKS
  logic first_head_valid;
  wt_ord_entry_t first_head;
  wt_ord_shape_t first_head_shape;
  wt_story_t [1:0] first_head_story;
  wt_story_t [1:0] further_head_story;
  wt_ord_shape_t [WT_LANES-1:0] first_bypass_shape;
  logic [WT_LANES-1:0] first_bypass_valid;
  wt_ord_entry_t [WT_LANES-1:0] first_bypass;
  wt_ord_take_e first_take;
  logic first_soon;
  logic further_head_valid;
  wt_ord_entry_t further_head;
  logic further_pop;
  logic further_new_valid;
  logic further_new_lane;
  wt_ord_entry_t [WT_LANES-1:0] further_lane_new;
  logic further_take_new;
  logic [WT_LANES-1:0] log_valid;
  wt_event_t [WT_LANES-1:0] log_event;
  logic [WT_LANES-1:0] log_pending;
  logic start_event_pending;
  logic [WT_LANES-1:0] overflow_valid;
  wt_event_t [WT_LANES-1:0] overflow_event;
  logic [WT_LANES-1:0] full_valid;
  wt_event_t [WT_LANES-1:0] full_event;
  logic stale_valid;
  wt_event_t stale_event;
  logic stale_further_valid;
  wt_event_t stale_further_event;
  logic [WT_RULES-1:0] queue_rearm;
  wt_busy_t queue_busy;
  logic complete_valid;
  wt_ord_entry_t complete_entry;
  logic first_event_valid;
  wt_event_t first_event;
  logic first_event_replay;
  logic end_event_valid;
  wt_event_t end_event;
  logic start_event_valid;
  wt_event_t start_event;
  logic replay_stale_valid;
  wt_event_t replay_stale_event;
  logic [WT_RULES-1:0] stream_rearm;
  wt_busy_t stream_busy;
  logic [WT_LANES-1:0] unret_valid;
  wt_event_t [WT_LANES-1:0] unret_event;
  logic [WT_LANES-1:0] unret_lost;

  wt_ord_queue #(
      .CFG(CFG),
      .fire_t(fire_t),
      .story_t(story_t),
      .verdict_t(verdict_t),
      .twr_t(twr_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fire(fire_q),
      .fire_ahead_valid(fire_valid),
      .fire_ahead_story(fire_story),
      .story(story),
      .verdict(verdict),
      .twr(twr),
      .ver(ver),
      .cycle(cycle_q),
      .newest(newest),
      .hist_tod(hist_tod),
      .first_soon(first_soon),
      .first_head_valid(first_head_valid),
      .first_head(first_head),
      .first_head_shape(first_head_shape),
      .first_head_story(first_head_story),
      .first_bypass_valid(first_bypass_valid),
      .first_bypass(first_bypass),
      .first_bypass_shape(first_bypass_shape),
      .first_take(first_take),
      .further_head_valid(further_head_valid),
      .further_head(further_head),
      .further_head_story(further_head_story),
      .further_pop(further_pop),
      .further_new_valid(further_new_valid),
      .further_new_lane(further_new_lane),
      .further_lane_new(further_lane_new),
      .further_take_new(further_take_new),
      .log_valid(log_valid),
      .log_event(log_event),
      .log_pending(log_pending),
      .overflow_valid(overflow_valid),
      .overflow_event(overflow_event),
      .full_valid(full_valid),
      .full_event(full_event),
      .stale_valid(stale_valid),
      .stale_event(stale_event),
      .stale_further_valid(stale_further_valid),
      .stale_further_event(stale_further_event),
      .rearm(queue_rearm),
      .busy(queue_busy)
  );

  wt_ord_stream #(
      .CFG(CFG),
      .story_t(story_t),
      .verdict_t(verdict_t),
      .twr_t(twr_t),
      .settings_t(settings_t)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .story(story),
      .verdict(verdict),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .kill(kill_now),
      .kill_cut(kill_q),
      .second_tick(second_tick),
      .cycle(cycle_stream_q),
      .tod_sampled(tod_sampled),
      .newest(newest),
      .first_soon(first_soon),
      .hist_tod(hist_tod),
      .first_head_valid(first_head_valid),
      .first_head(first_head),
      .first_head_shape(first_head_shape),
      .first_head_story(first_head_story),
      .first_bypass_valid(first_bypass_valid),
      .first_bypass(first_bypass),
      .first_bypass_shape(first_bypass_shape),
      .first_take(first_take),
      .further_head_valid(further_head_valid),
      .further_head(further_head),
      .further_head_story(further_head_story),
      .further_pop(further_pop),
      .further_new_valid(further_new_valid),
      .further_new_lane(further_new_lane),
      .further_lane_new(further_lane_new),
      .further_take_new(further_take_new),
      .ord_tdata(ord_tdata),
      .ord_tkeep(ord_tkeep),
      .ord_tvalid(ord_tvalid),
      .ord_tlast(ord_tlast),
      .ord_tuser(ord_tuser),
      .ord_tready(ord_tready),
      .complete_valid(complete_valid),
      .complete_entry(complete_entry),
      .first_event_valid(first_event_valid),
      .first_event(first_event),
      .first_event_replay(first_event_replay),
      .end_event_valid(end_event_valid),
      .end_event(end_event),
      .start_event_valid(start_event_valid),
      .start_event(start_event),
      .start_event_pending(start_event_pending),
      .replay_stale_valid(replay_stale_valid),
      .replay_stale_event(replay_stale_event),
      .rearm(stream_rearm),
      .busy(stream_busy)
  );

  wt_ord_unret #(
      .story_t(story_t),
      .verdict_t(verdict_t),
      .decide_t(decide_t)
  ) u_unret (
      .clk(clk),
      .rst_n(rst_n),
      .story(story),
      .verdict(verdict),
      .cycle(cycle),
      .complete_valid(complete_valid),
      .complete_entry(complete_entry),
      .decide(decide),
      .event_valid(unret_valid),
      .event_rec(unret_event),
      .lost(unret_lost)
  );

  // REARM AND BUSY
  // The queue and the stream give busy a cycle ahead, so the register shows the busy of
  // this cycle. Both template versions are cleared after reset, so they are busy from it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm <= '0;
      busy  <= '0;
      busy.tmpl <= '1;
    end else begin
      rearm <= queue_rearm | stream_rearm;
      busy  <= queue_busy | stream_busy;
    end
  end

  // EVENTS
  // The records of a cycle are registered before they are queued and counted, because
  // some come from the end of the start decision. The order of records is not specified.
  logic [Sources-1:0] source_valid;
  wt_event_t [Sources-1:0] source_event;
  logic [Sources-1:0] source_pending;  // made from a held fire, trigger ToD still to come
  logic [Sources-1:0] staged_pending;
  logic [Sources-1:0] staged_valid;
  wt_event_t [Sources-1:0] staged_event;
  logic staged_replay;  // the order start record is a replay
  logic [WT_LANES-1:0] staged_lost;
  wt_event_t [Events-1:0] event_buffer;
  logic [EventW-1:0] event_read;
  logic [EventW-1:0] event_write;
  logic [EventW:0] event_count;
  logic [Sources-1:0][EventW:0] source_rank;  // valid records ahead of this one
  logic [EventW:0] staged_count;
  logic [4:0] events_lost;
  logic [EventW:0] events_written;

  assign source_valid = {
    unret_valid[1],
    unret_valid[0],
    replay_stale_valid,
    stale_further_valid,
    stale_valid,
    full_valid[1],
    full_valid[0],
    overflow_valid[1],
    overflow_valid[0],
    log_valid[1],
    log_valid[0],
    start_event_valid,
    end_event_valid,
    first_event_valid
  };
  assign source_pending = {
    5'b0,
    2'b11,
    2'b11,
    log_pending[1],
    log_pending[0],
    start_event_pending,
    2'b0
  };
  assign source_event = {
    unret_event[1],
    unret_event[0],
    replay_stale_event,
    stale_further_event,
    stale_event,
    full_event[1],
    full_event[0],
    overflow_event[1],
    overflow_event[0],
    log_event[1],
    log_event[0],
    start_event,
    end_event,
    first_event
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid  <= '0;
      staged_event  <= '0;
      staged_pending <= '0;
      staged_replay <= 1'b0;
      staged_lost   <= '0;
    end else begin
      staged_valid  <= source_valid;
      staged_event  <= source_event;
      staged_pending <= source_pending;
      staged_replay <= first_event_replay;
      staged_lost   <= unret_lost;
    end
  end

  // A record goes to the place of its rank among the valid records of the cycle. The
  // ranks come from the staged registers alone, so every buffer entry picks its record by
  // comparing ranks with its own distance from the write index, with no running count.
  // Whether an entry is free comes from the buffer registers alone, beside the ranks.
  logic [Events-1:0] entry_free;

  always_comb begin
    logic [EventW:0] space;
    space = (EventW + 1)'(Events) - event_count;
    staged_count = (EventW + 1)'($countones(staged_valid));
    for (int unsigned s = 0; s < Sources; s++) begin
      source_rank[s] = (EventW + 1)'($countones(staged_valid & (((Sources)'(1) << s) - 1'b1)));
    end
    for (int unsigned e = 0; e < Events; e++) begin
      logic [EventW-1:0] distance;
      distance = EventW'(e) - event_write;
      entry_free[e] = {1'b0, distance} < space;
    end
    events_written = (staged_count < space) ? staged_count : space;
    events_lost = 5'(staged_lost[0]) + 5'(staged_lost[1]) + 5'(staged_count - events_written);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_buffer <= '0;
      event_read <= '0;
      event_write <= '0;
      event_count <= '0;
      event_out <= '0;
    end else begin
      logic popped;
      for (int unsigned e = 0; e < Events; e++) begin
        logic [EventW-1:0] distance;
        distance = EventW'(e) - event_write;
        for (int unsigned s = 0; s < Sources; s++) begin
          if (staged_valid[s] && entry_free[e] && (source_rank[s] == {1'b0, distance})) begin
            event_buffer[e] <= staged_event[s];
            if (staged_pending[s]) begin
              event_buffer[e].tod_trigger <= hist_tod[staged_event[s].lane];
            end
          end
        end
      end
      event_write <= event_write + EventW'(events_written);
      popped = (event_count != '0);
      event_out.valid <= popped;
      event_out.event_rec <= event_buffer[event_read];
      if (popped) begin
        event_read <= event_read + 1'b1;
      end
      event_count <= event_count + events_written - (EventW + 1)'(popped);
    end
  end

  // COUNTERS
  // Increments above three in one cycle carry over to the next cycles.
  logic [WT_COUNTERS-1:0][CarryW-1:0] carry;
  logic [WT_COUNTERS-1:0][CarryW-1:0] increment;

  always_comb begin
    increment = '0;
    for (int unsigned s = 0; s < Sources; s++) begin
      if (staged_valid[s]) begin
        case (staged_event[s].kind)
          WT_EV_ORDER: increment[WT_CNT_ORDERS] = increment[WT_CNT_ORDERS] + 1'b1;
          WT_EV_ORDER_LATE: begin
            increment[WT_CNT_ORDERS] = increment[WT_CNT_ORDERS] + 1'b1;
            if (!((s == 0) && staged_replay)) begin
              increment[WT_CNT_ORDERS_LATE] = increment[WT_CNT_ORDERS_LATE] + 1'b1;
            end
          end
          WT_EV_CUT: increment[WT_CNT_CUT] = increment[WT_CNT_CUT] + 1'b1;
          WT_EV_CAP_STORY: increment[WT_CNT_CAP_STORY] = increment[WT_CNT_CAP_STORY] + 1'b1;
          WT_EV_CAP_SECOND: increment[WT_CNT_CAP_SECOND] = increment[WT_CNT_CAP_SECOND] + 1'b1;
          WT_EV_KILLED: increment[WT_CNT_KILLED] = increment[WT_CNT_KILLED] + 1'b1;
          WT_EV_QUEUE_FULL: increment[WT_CNT_QUEUE_FULL] = increment[WT_CNT_QUEUE_FULL] + 1'b1;
          WT_EV_RETRACTED: increment[WT_CNT_RETRACTED] = increment[WT_CNT_RETRACTED] + 1'b1;
          WT_EV_UNRETRACTABLE: begin
            increment[WT_CNT_UNRETRACTABLE] = increment[WT_CNT_UNRETRACTABLE] + 1'b1;
          end
          WT_EV_GAP, WT_EV_REVERT, WT_EV_TRUNC, WT_EV_LATE_HIT, WT_EV_NO_CONTEXT, WT_EV_LINE_RESET:
          ;
          default: ;
        endcase
      end
    end
    increment[WT_CNT_UNRETRACTABLE] = increment[WT_CNT_UNRETRACTABLE] +
        CarryW'(staged_lost[0]) + CarryW'(staged_lost[1]);
    increment[WT_CNT_EVENTS_DROPPED] = CarryW'(events_lost);
  end

  // Counts leave through a register, a cycle after their records reach the buffer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
      count <= '0;
    end else begin
      for (int unsigned c = 0; c < WT_COUNTERS; c++) begin
        logic [CarryW:0] total;
        total = {1'b0, carry[c]} + {1'b0, increment[c]};
        carry[c] <= (total > (CarryW + 1)'(2'd3)) ? CarryW'(total - (CarryW + 1)'(2'd3)) : '0;
        count[c] <= (total > (CarryW + 1)'(2'd3)) ? 2'd3 : total[1:0];
      end
    end
  end

  // ASSERTIONS
  a_event_level :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (32'(event_count) <= Events))
  else $error("wt_ord: event buffer over its size");

  a_counter_carry :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      (carry[WT_CNT_RETRACTED] < CarryLimit) && (carry[WT_CNT_QUEUE_FULL] < CarryLimit) &&
      (carry[WT_CNT_EVENTS_DROPPED] < CarryLimit))
  else $error("wt_ord: counter carry near overflow");

  a_event_pop :
  assert property (@(posedge clk) disable iff (!rst_n) event_out.valid |-> $past(event_count) != '0)
  else $error("wt_ord: event record given from an empty buffer");

  a_event_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(event_count) + 32'(events_written) <= Events)
  else $error("wt_ord: event buffer written past its size");

  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |->
      32'($countones(entry_free)) + 32'(event_count) == Events)
  else $error("wt_ord: free event entries and buffer level disagree");

  a_cycle_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      (cycle_q == cycle) && (cycle_stream_q == cycle))
  else $error("wt_ord: registered cycle count differs from cycle");

  a_kill_order :
  assert property (@(posedge clk) disable iff (!rst_n) kill_q |-> kill_now)
  else $error("wt_ord: kill active without blocking picks");

  a_template_loader :
  assert property (@(posedge clk) disable iff (!rst_n)
      twr.valid && (twr.table_id == WT_TBL_TDATA || twr.table_id == WT_TBL_TDESC) |->
      !busy.tmpl[~ver.tmpl])
  else $error("wt_ord: template write to a version in use");

endmodule
