// Stream side of the order unit: orders in flight, cuts, the replay and the template reads.
module wt_ord_stream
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
    input logic                     kill_cut,     // sticky kill, cuts the orders being sent
    input logic                     second_tick,
    input wt_stamp_t                cycle,
    input wt_tod_t                  tod_sampled,
    input wt_story_t                newest,
    input logic                     first_soon,
    input wt_tod_t   [WT_LANES-1:0] hist_tod,      // trigger ToD of the fires two cycles back

    // queue side
    input  logic                         first_head_valid,
    input  wt_ord_entry_t                first_head,
    input  wt_ord_shape_t                first_head_shape,
    input  wt_story_t     [         1:0] first_head_story,
    input  logic          [WT_LANES-1:0] first_bypass_valid,
    input  wt_ord_entry_t [WT_LANES-1:0] first_bypass,
    output wt_ord_shape_t [WT_LANES-1:0] first_bypass_shape,
    output wt_ord_take_e                 first_take,
    input  logic                         further_head_valid,
    input  wt_ord_entry_t                further_head,
    input  wt_story_t     [         1:0] further_head_story,
    output logic                         further_pop,
    input  logic                         further_new_valid,
    input  logic                         further_new_lane,
    input  wt_ord_entry_t [WT_LANES-1:0] further_lane_new,
    output logic                         further_take_new,

    // order stream
    output logic [63:0] ord_tdata,
    output logic [ 7:0] ord_tkeep,
    output logic        ord_tvalid,
    output logic        ord_tlast,
    output logic        ord_tuser,
    input  logic        ord_tready,

    output logic                         complete_valid,     // natural last beat of an order shown
    output wt_ord_entry_t                complete_entry,
    output logic                         first_event_valid,
    output wt_event_t                    first_event,
    output logic                         first_event_replay,
    output logic                         end_event_valid,
    output wt_event_t                    end_event,
    output logic                         start_event_valid,
    output wt_event_t                    start_event,
    output logic                         start_event_pending,
    output logic                         replay_stale_valid,
    output wt_event_t                    replay_stale_event,
    output logic          [WT_RULES-1:0] rearm,
    output wt_busy_t                     busy  // of the next cycle
);

  localparam int unsigned Templates = CFG.templates;
  localparam int unsigned TmplW = $clog2(Templates);
  localparam int unsigned WordW = WT_ORD_WORD_W;
  localparam int unsigned RamAddrW = $clog2(2 * Templates * WT_TMPL_WORDS);
  localparam int unsigned FirstAddrW = $clog2(2 * Templates);
  localparam int unsigned Records = WT_ORD_RECORDS;
  localparam int unsigned RecordW = WT_ORD_RECORD_W;

  typedef struct packed {
    logic valid;
    wt_ord_entry_t entry;
    wt_ord_id_t order_id;
    wt_ord_shape_t shape;
    logic [WordW-1:0] next_word;
    logic first;  // first order of its story, never cut by scheduling
    logic replay;
    logic stale;  // no verdict cuts it any more
    logic complete;  // natural last beat presented
    logic ended;  // cut, its last issued beat carries tlast and tuser
    wt_event_e end_kind;
    wt_stamp_t due_cycle;
  } record_t;

  typedef struct packed {
    logic valid;
    wt_ord_entry_t entry;
    wt_ord_id_t order_id;
    wt_ord_shape_t shape;
  } replay_t;

  typedef struct packed {
    logic valid;
    wt_event_e kind;
    wt_ord_entry_t entry;
    logic replay;
    wt_stamp_t cycle;
    logic [RecordW-1:0] record;
  } port_event_t;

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

  // START DECISION
  record_t [Records-1:0] records;
  logic issuing;  // an order still has words to read
  logic issuing_now;  // and is not cut by a verdict or the kill in this cycle
  logic [RecordW-1:0] current;
  replay_t replay;
  logic credit;
  logic record_free;
  logic [RecordW-1:0] free_record;
  logic first_valid;
  wt_ord_entry_t first_candidate;
  wt_ord_winner_e winner;
  logic can_start;
  logic go;
  wt_ord_start_t start;

  always_comb begin
    record_free = 1'b0;
    free_record = '0;
    for (int i = Records - 1; i >= 0; i--) begin
      if (!records[i].valid) begin
        record_free = 1'b1;
        free_record = RecordW'(unsigned'(i));
      end
    end
  end

  wt_ord_start #(
      .CFG(CFG),
      .story_t(story_t),
      .verdict_t(verdict_t),
      .twr_t(twr_t),
      .settings_t(settings_t)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .story(story),
      .verdict(verdict),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .kill(kill),
      .second_tick(second_tick),
      .cycle(cycle),
      .newest(newest),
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
      .replay_valid(replay.valid),
      .replay_entry(replay.entry),
      .replay_order_id(replay.order_id),
      .replay_shape(replay.shape),
      .issuing(issuing_now),
      .current_first(records[current].first),
      .current_replay(records[current].replay),
      .credit(credit),
      .record_free(record_free),
      .first_valid(first_valid),
      .first_candidate(first_candidate),
      .winner(winner),
      .can_start(can_start),
      .go(go),
      .start(start),
      .start_event_valid(start_event_valid),
      .start_event(start_event)
  );

  assign start_event_pending = start.entry.tod_pending;

  // ORDER ENDS
  // A cut marks the latest issued beat of the order as its last, with tuser; that beat is
  // never the one on the port, because an unfinished order always has a later beat in flight.
  logic head_shown;
  wt_ord_beat_t head;
  logic [Records-1:0] complete_now;
  logic [Records-1:0] end_now;
  logic [Records-1:0] external_end;  // cut by a verdict or the kill, not for a first order
  wt_event_e [Records-1:0] end_kind_now;
  logic current_ended;
  logic replay_create;
  logic replay_stale;
  wt_rule_set_t record_rearm;

  logic [Records-1:0] endable;
  logic [Records-1:0] retract;

  // Cuts that do not depend on the pick, kept apart from it
  always_comb begin
    record_rearm = '0;
    for (int unsigned r = 0; r < Records; r++) begin
      complete_now[r] = records[r].complete ||
          (head_shown && head.owned && (32'(head.record) == r) && head.last && !head.user);
      endable[r] = records[r].valid && !records[r].ended && !complete_now[r];
      retract[r] = endable[r] && !records[r].stale &&
          !wt_ord_stale(records[r].entry.story.story, newest) &&
          story_hit(records[r].entry.story.story, verdict);
      external_end[r] = retract[r] || (endable[r] && kill_cut);
      if (retract[r]) begin
        end_kind_now[r] = WT_EV_RETRACTED;
      end else if (kill_cut) begin
        end_kind_now[r] = WT_EV_KILLED;
      end else begin
        end_kind_now[r] = WT_EV_CUT;
      end
      if (retract[r] && records[r].entry.oneshot) begin
        record_rearm[records[r].entry.rule] = 1'b1;
      end
    end
    // An order cut by a verdict or the kill has issued its last beat a cycle ago, so the
    // stream is free for the pick of this cycle.
    issuing_now = issuing && !external_end[current];
    if (replay.valid && !replay.entry.retracted && replay.entry.oneshot && !replay_stale &&
        story_hit(
            replay.entry.story.story, verdict
        )) begin
      record_rearm[replay.entry.rule] = 1'b1;
    end
  end

  // Cuts for a first order that starts now
  always_comb begin
    for (int unsigned r = 0; r < Records; r++) begin
      end_now[r] = external_end[r] ||
          (endable[r] && go && (winner == WT_WIN_FIRST) && issuing && (32'(current) == r));
    end
    current_ended = issuing && end_now[current];
    replay_create = go && (winner == WT_WIN_FIRST) && issuing &&
        (end_kind_now[current] == WT_EV_CUT);
  end

  // A stale replay leaves at once, unless the pick drops it in the same cycle.
  assign replay_stale = wt_ord_stale(replay.entry.story.story, newest);
  assign replay_stale_valid = replay.valid && replay_stale && !((winner == WT_WIN_REPLAY) && can_start);
  assign replay_stale_event = wt_ord_event(WT_EV_QUEUE_FULL, replay.entry, cycle, '0);

  assign rearm = record_rearm;

  // TEMPLATE READS
  // Word 0 of every template has two copies of its own, one read for the first-order
  // candidate and one for the replay or the further head in every cycle. Their addresses
  // come from registers, and the start decision only picks the data a cycle later, because
  // the decision is too late for an address.
  // The main copy spans 64 macros and registers its inputs, so it is addressed a cycle
  // ahead with the word that the stream may issue next. That is word 1 of an order that
  // starts now, or else the next word of the order on the stream, counting a word issued
  // now. A read that the stream then does not use is harmless.
  logic [FirstAddrW-1:0] first_read_address;
  logic word0_read;
  logic [FirstAddrW-1:0] word0_read_address;
  logic next_read;
  logic [RamAddrW-1:0] next_read_address;

  always_comb begin
    first_read_address = {first_candidate.story.tver, first_candidate.tmpl[TmplW-1:0]};

    if (replay.valid) begin
      word0_read_address = {replay.entry.story.tver, replay.entry.tmpl[TmplW-1:0]};
    end else if (further_head_valid) begin
      word0_read_address = {further_head.story.tver, further_head.tmpl[TmplW-1:0]};
    end else begin
      word0_read_address = {
        further_lane_new[further_new_lane].story.tver,
        further_lane_new[further_new_lane].tmpl[TmplW-1:0]
      };
    end
    word0_read = replay.valid || further_head_valid || further_new_valid;

    next_read = go || issuing;
    if (go) begin
      next_read_address = {start.entry.story.tver, start.entry.tmpl[TmplW-1:0], WordW'(1)};
    end else begin
      next_read_address = {
        records[current].entry.story.tver,
        records[current].entry.tmpl[TmplW-1:0],
        records[current].next_word + WordW'(credit)
      };
    end
  end

  // ISSUE
  logic issue_continue;
  logic issue;
  logic [RecordW-1:0] issue_record;
  logic [WordW-1:0] issue_word;
  logic issue_last;

  always_comb begin
    // Without a start, the order on the stream ends only by an external cut.
    issue_continue = !go && issuing_now && credit;
    issue = go || issue_continue;
    if (go) begin
      issue_record = free_record;
      issue_word   = '0;
      issue_last   = (start.shape.words == (WordW + 1)'(1'b1));
    end else begin
      issue_record = current;
      issue_word   = records[current].next_word;
      issue_last   = ({1'b0, records[current].next_word} == records[current].shape.words - 1'b1);
    end
  end

  // RECORDS
  port_event_t first_pending;
  port_event_t end_pending;
  logic pop;

  assign pop = head_shown && ord_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records <= '0;
      issuing <= 1'b0;
      current <= '0;
      replay <= '0;
      first_pending <= '0;
      end_pending <= '0;
    end else begin
      // cuts
      for (int unsigned r = 0; r < Records; r++) begin
        if (records[r].entry.tod_pending) begin
          records[r].entry.tod_trigger <= hist_tod[records[r].entry.story.lane];
          records[r].entry.tod_pending <= 1'b0;
        end
        if (records[r].valid && wt_ord_stale(records[r].entry.story.story, newest)) begin
          records[r].stale <= 1'b1;
        end
        if (end_now[r]) begin
          records[r].ended <= 1'b1;
          records[r].end_kind <= end_kind_now[r];
        end
        if (head_shown && head.owned && (32'(head.record) == r) && head.last && !head.user) begin
          records[r].complete <= 1'b1;
        end
      end

      // words
      if (issue_continue) begin
        records[current].next_word <= records[current].next_word + 1'b1;
        if (issue_last) begin
          issuing <= 1'b0;
        end
      end else if (current_ended) begin
        issuing <= 1'b0;
      end

      // port
      first_pending.valid <= 1'b0;
      end_pending.valid   <= 1'b0;
      if (pop && head.owned) begin
        if (head.first) begin
          first_pending <= '{
              valid: 1'b1,
              kind: ((cycle == records[head.record].due_cycle) && !records[head.record].replay) ?
                  WT_EV_ORDER : WT_EV_ORDER_LATE,
              entry: records[head.record].entry,
              replay: records[head.record].replay,
              cycle: cycle,
              record: head.record
          };
        end
        if (head.last) begin
          records[head.record].valid <= 1'b0;
          end_pending <= '{
              valid: records[head.record].ended,
              kind: records[head.record].end_kind,
              entry: records[head.record].entry,
              replay: records[head.record].replay,
              cycle: cycle,
              record: head.record
          };
        end
      end

      // replay
      if (((winner == WT_WIN_REPLAY) && can_start) || replay_stale_valid) begin
        replay.valid <= 1'b0;
      end
      if (replay.valid && story_hit(replay.entry.story.story, verdict)) begin
        replay.entry.retracted <= 1'b1;
      end
      // A free replay register takes the order on the stream in every cycle, and the cut
      // sets only its valid bit, so that the late create does not reach every bit.
      if (!replay.valid) begin
        replay <= '{
            valid: replay_create,
            entry: wt_ord_resolve(records[current].entry, hist_tod),
            order_id: records[current].order_id,
            shape: records[current].shape
        };
      end

      // start
      // The free record takes the picked order in every cycle, and go sets only its valid
      // bit, so the late go does not have to reach the enable of every record bit.
      if (record_free) begin
        records[free_record] <= '{
            valid: go,
            entry: start.entry,
            order_id: start.order_id,
            shape: start.shape,
            next_word: WordW'(1),
            first: start.first,
            replay: start.replay,
            stale: 1'b0,
            complete: 1'b0,
            ended: 1'b0,
            end_kind: WT_EV_ORDER,
            due_cycle: start.due_cycle
        };
      end
      if (go) begin
        issuing <= (start.shape.words != (WordW + 1)'(1'b1));
        current <= free_record;
      end
    end
  end

  // BEATS
  wt_ord_patch_t [Records-1:0] patch;
  logic template_write;
  logic template_bank;
  logic template_clear;
  logic template_clear_next;

  always_comb begin
    for (int unsigned r = 0; r < Records; r++) begin
      wt_ord_entry_t resolved;
      resolved = wt_ord_resolve(records[r].entry, hist_tod);
      patch[r] = '{
          desc: records[r].shape.desc,
          last_keep: records[r].shape.last_keep,
          tod_trigger: resolved.tod_trigger,
          story_id: records[r].entry.story.story_id,
          order_id: wt_ord_id_value(records[r].order_id)
      };
    end
  end

  wt_ord_beats #(
      .CFG  (CFG),
      .twr_t(twr_t)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .twr(twr),
      .ver(ver),
      .next_read(next_read),
      .next_read_address(next_read_address),
      .first_read(first_valid),
      .first_read_address(first_read_address),
      .word0_read(word0_read),
      .word0_read_address(word0_read_address),
      .issue(issue),
      .issue_record(issue_record),
      .issue_word(issue_word),
      .issue_last(issue_last),
      .issue_first_word(go && (winner == WT_WIN_FIRST)),
      .patch(patch),
      .end_now(end_now),
      .template_write(template_write),
      .template_bank(template_bank),
      .template_clear(template_clear),
      .template_clear_next(template_clear_next),
      .credit(credit),
      .head_shown(head_shown),
      .head(head),
      .ord_tdata(ord_tdata),
      .ord_tkeep(ord_tkeep),
      .ord_tvalid(ord_tvalid),
      .ord_tlast(ord_tlast),
      .ord_tuser(ord_tuser),
      .ord_tready(ord_tready)
  );

  // RESULTS
  always_comb begin
    complete_valid = head_shown && head.owned && head.last && !head.user &&
        !records[head.record].complete;
    complete_entry = records[head.record].entry;
    first_event_valid = first_pending.valid;
    first_event_replay = first_pending.replay;
    first_event = wt_ord_event(first_pending.kind, first_pending.entry, first_pending.cycle,
                               tod_sampled);
    end_event_valid = end_pending.valid;
    end_event = wt_ord_event(end_pending.kind, end_pending.entry, end_pending.cycle, '0);
  end

  // BUSY
  // The unit registers busy at its port, so the value here is that of the next cycle, from
  // the records and the replay as this cycle leaves them. A record whose last beat leaves is
  // free, and the free record takes the order that starts.
  wt_busy_t busy_now;  // busy of this cycle, for the check
  logic leaving;

  always_comb begin
    leaving = pop && head.owned && head.last;
    busy = '0;
    for (int unsigned r = 0; r < Records; r++) begin
      if (records[r].valid && !(leaving && (32'(head.record) == r))) begin
        busy.tmpl[records[r].entry.story.tver] = 1'b1;
      end
    end
    if (go) begin
      busy.tmpl[start.entry.story.tver] = 1'b1;
    end
    if (replay.valid && !(((winner == WT_WIN_REPLAY) && can_start) || replay_stale_valid)) begin
      busy.tmpl[replay.entry.story.tver] = 1'b1;
    end
    if (!replay.valid && replay_create) begin
      busy.tmpl[records[current].entry.story.tver] = 1'b1;
    end
    if (template_clear_next) begin
      busy.tmpl = '1;
    end
  end

  always_comb begin
    busy_now = '0;
    for (int unsigned r = 0; r < Records; r++) begin
      if (records[r].valid) begin
        busy_now.tmpl[records[r].entry.story.tver] = 1'b1;
      end
    end
    if (replay.valid) begin
      busy_now.tmpl[replay.entry.story.tver] = 1'b1;
    end
    if (template_clear) begin
      busy_now.tmpl = '1;
    end
  end

  // ASSERTIONS
  a_first_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head.owned && head.first && records[head.record].first |->
      !(16'(cycle - records[head.record].due_cycle) >= 16'h8000))
  else $error("wt_ord_stream: first order left before its due cycle");

  a_first_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_pending.valid && first_pending.entry.first && (first_pending.kind == WT_EV_ORDER) |->
      first_pending.cycle == first_pending.entry.stamp + wt_stamp_t'(WT_N))
  else $error("wt_ord_stream: first order off its due cycle without a late flag");

  a_first_never_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && (winner == WT_WIN_FIRST) && issuing_now |-> !records[current].first)
  else $error("wt_ord_stream: first order cut for another first order");

  a_cut_once :
  assert property (@(posedge clk) disable iff (!rst_n) replay_create |-> !replay.valid)
  else $error("wt_ord_stream: second order cut while a replay is pending");

  a_replay_protected :
  assert property (@(posedge clk) disable iff (!rst_n) replay_create |->
      !records[current].replay && !records[current].first)
  else $error("wt_ord_stream: replay or first order cut for a first order");

  a_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> !records[free_record].valid)
  else $error("wt_ord_stream: order started into a busy record");

  a_first_event_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_event_valid && first_event_replay |-> first_event.kind == WT_EV_ORDER_LATE)
  else $error("wt_ord_stream: replay start logged as on time");

  a_cut_lands :
  assert property (@(posedge clk) disable iff (!rst_n) issuing |->
      !(head_shown && head.owned && (head.record == current) && head.newest))
  else $error("wt_ord_stream: latest beat of an unfinished order is on the port");

  a_first_word_read :
  assert property (@(posedge clk) disable iff (!rst_n) go && (winner == WT_WIN_FIRST) |->
      first_read_address == {start.entry.story.tver, start.entry.tmpl[TmplW-1:0]})
  else $error("wt_ord_stream: first word read for another template");

  a_word0_read :
  assert property (@(posedge clk) disable iff (!rst_n) go && (winner != WT_WIN_FIRST) |->
      word0_read && (word0_read_address == {start.entry.story.tver, start.entry.tmpl[TmplW-1:0]}))
  else $error("wt_ord_stream: first word of a replay or further order read elsewhere");

  a_next_word_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue_continue |->
      $past(next_read) && ($past(next_read_address) == {
        records[current].entry.story.tver,
        records[current].entry.tmpl[TmplW-1:0],
        records[current].next_word
      }))
  else $error("wt_ord_stream: later word of an order not read a cycle ahead");

  // Reads and writes of the main copy pass its input stage together, so a version that is
  // read must not be written in the same cycle.
  a_next_read_version :
  assert property (@(posedge clk) disable iff (!rst_n) next_read && template_write |->
      next_read_address[RamAddrW-1] != template_bank)
  else $error("wt_ord_stream: template version written while its later words are read");

  a_template_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      template_write |-> !busy_now.tmpl[template_bank])
  else $error("wt_ord_stream: template version written while an order uses it");

  a_busy_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> busy_now == $past(busy))
  else $error("wt_ord_stream: busy of the next cycle differs from the records");

endmodule
