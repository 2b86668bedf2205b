// One lane of the dispatcher: symbol numbering, window starts and writes, beat map.
module wt_disp_lane
  import wt_pkg::*;
#(
    parameter type sym_group_t = wt_sym_group_t,
    parameter type win_write_t = wt_win_write_t,
    parameter type beat_map_t = wt_beat_map_t,
    parameter int unsigned STAGE_DEPTH = 16,
    parameter int unsigned W0_WAIT_MAX = 8,
    localparam int unsigned WRITE_PORTS = 3,
    localparam int unsigned GROUP_SYMS = 8,
    localparam int unsigned WINDOWS = 16,
    localparam int unsigned WAIT_W = $clog2(W0_WAIT_MAX + 1)
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input sym_group_t group,
    input logic       story_image, // image of the lane's latest story record

    // depth-2 lookups
    output logic                       lookup_image,
    output wt_sym_t   [GROUP_SYMS-1:0] lookup_prev,
    output logic      [GROUP_SYMS-1:0] lookup_prev_valid,
    output wt_sym_t   [GROUP_SYMS-1:0] lookup_symbol,
    input  logic      [GROUP_SYMS-1:0] d2_hit,
    input  wt_state_t [GROUP_SYMS-1:0] d2_state,

    // context pick
    output logic                 request,
    output logic                 request_warm,
    output logic                 request_image,
    input  logic                 grant,
    input  logic [ WT_CTX_W-1:0] grant_ctx,
    input  logic [WT_RBUF_W-1:0] grant_rbuf,

    // no-context report and early buffer release
    output logic                     fail,
    output wt_stamp_t                fail_stamp,
    output logic      [        15:0] fail_delay,
    output wt_story_t                fail_story,
    output logic                     warm_only,
    output logic      [WT_CTX_W-1:0] warm_only_ctx,

    output logic headline_active,
    output logic headline_image,

    output win_write_t [WRITE_PORTS-1:0] win_write,
    output beat_map_t beat_map
);

  localparam int unsigned POS_W = WT_POS_W + 1;  // counts to 256
  localparam int unsigned NUM_W = $clog2(GROUP_SYMS + 1);
  localparam int unsigned OFFSET_W = $clog2(WT_WIN_BUF);
  localparam logic [POS_W-1:0] LAST_COLD_POS = POS_W'(WT_WIN_SYMS - 1);

  typedef enum logic [1:0] {
    WIN_NONE,
    WIN_PENDING,
    WIN_ACTIVE,
    WIN_LOST
  } win_state_e;

  typedef struct packed {
    wt_sym_t symbol;
    logic d2_valid;
    wt_state_t d2_state;
  } held_sym_t;

  typedef struct packed {
    logic valid;
    logic [WT_CTX_W-1:0] ctx;
    logic [OFFSET_W-1:0] first;
    wt_win_sym_t [GROUP_SYMS-1:0] sym;
  } write_t;

  // HEADLINE STATE
  logic tag;
  logic image;
  wt_story_t story_number;
  logic [POS_W-1:0] next_pos;
  wt_sym_t prev_symbol;
  logic ended;
  logic [POS_W-1:0] end_pos;

  // window table, two headlines deep
  win_state_e win_state[2][WINDOWS];
  logic [WT_CTX_W-1:0] win_ctx[2][WINDOWS];
  logic [WT_RBUF_W-1:0] win_rbuf[2][WINDOWS];

  // window 0
  logic w0_pending;
  logic [WAIT_W-1:0] w0_wait;
  wt_stamp_t w0_stamp;
  logic [OFFSET_W-1:0] w0_next;
  logic w0_done;
  held_sym_t head_store[WT_WIN_SYMS];
  held_sym_t [GROUP_SYMS-1:0] staged;  // last group on its way into the head store
  logic [GROUP_SYMS-1:0] staged_valid;
  logic [GROUP_SYMS-1:0][3:0] staged_pos;

  // GROUP DECODE
  logic start_now;
  logic accept;
  logic [NUM_W-1:0] sym_count;
  logic [POS_W-1:0] base;
  logic [POS_W-1:0] received;
  logic [POS_W-1:0] group_end;
  logic tag_now;
  wt_story_t story_now;
  logic last_now;
  logic has_symbols;
  logic ended_now;
  logic [POS_W-1:0] end_now;
  held_sym_t [GROUP_SYMS-1:0] incoming;
  logic [GROUP_SYMS:0] taken;  // symbols taken by the headline, top bit clear
  logic [GROUP_SYMS-1:0] group_taken;

  assign start_now = group.start;
  assign accept = start_now || headline_active;
  assign base = start_now ? '0 : next_pos;
  assign tag_now = start_now ? !tag : tag;
  assign story_now = start_now ? group.story : story_number;
  assign last_now = accept && group.last;

  // The valid bits are packed from symbol 0 (a_group_packed), so the count is the place of
  // the last one and needs no adder.
  always_comb begin
    sym_count = '0;
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      if (group.valid[i] && ((i == GROUP_SYMS - 1) || !group.valid[(i+1)%GROUP_SYMS])) begin
        sym_count = sym_count | NUM_W'(i + 1);
      end
    end
    if (!accept) begin
      sym_count = '0;
    end
  end

  assign taken = {1'b0, accept ? group.valid : '0};
  assign group_taken = taken[GROUP_SYMS-1:0];
  assign received = base + POS_W'(sym_count);
  assign group_end = received - 1'b1;
  assign ended_now = last_now || (ended && !start_now);
  assign end_now = last_now ? group_end : end_pos;

  // DEPTH-2 LOOKUP
  // The image is chosen from registers alone, because the start flag arrives late and the
  // image selects among every row of the map. A start never comes while a headline is active
  // (a_start_after_end), and the lookups of a group outside a headline are not used.
  assign lookup_image = headline_active ? image : story_image;

  always_comb begin
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      lookup_symbol[i] = group.symbol[i];
      if (i == 0) begin
        lookup_prev[i] = prev_symbol;
        lookup_prev_valid[i] = base != '0;
      end else begin
        lookup_prev[i] = group.symbol[i-1];
        lookup_prev_valid[i] = 1'b1;
      end
      incoming[i] = '{symbol: group.symbol[i], d2_valid: d2_hit[i], d2_state: d2_state[i]};
    end
  end

  // GROUP PLAN
  // Offsets, windows and symbol routes of a group depend on the base and window 0's next
  // offset alone. They are worked out from the registers and for a start, and the start flag,
  // which arrives late and would reach every one of them, chooses between the two. A write's
  // symbols come from the group (pick) or, for window 0, from the head store or the end mark
  // (held). An offset from the base counts only below 8 (in), where a valid bit tells whether
  // the group reaches it.
  typedef struct packed {
    logic base_zero;
    logic [3:0] warm_offset;  // first position of the window k > 0 that begins here
    logic [4:0] warm_index;
    logic warm_index_ok;
    logic [WRITE_PORTS-1:0][1:0] warm_port;
    logic [WRITE_PORTS-1:0] warm_in_range;
    logic [WRITE_PORTS-1:0] warm_low_ok;  // the window still takes symbols at the base
    logic [WRITE_PORTS-1:0] warm_low_in;
    logic [WRITE_PORTS-1:0][2:0] warm_low;
    logic [WRITE_PORTS-1:0] warm_mark_ok;  // the base lies inside the window
    logic [WRITE_PORTS-1:0][OFFSET_W-1:0] warm_first_fill;
    logic [WRITE_PORTS-1:0][OFFSET_W-1:0] warm_first_mark;
    logic [WRITE_PORTS-1:0] warm_index_match;
    logic [WRITE_PORTS-1:0][GROUP_SYMS-1:0] warm_slot_ok;
    logic [WRITE_PORTS-1:0][GROUP_SYMS-1:0] warm_slot_last;
    logic [WRITE_PORTS-1:0][GROUP_SYMS-1:0] warm_slot_in;
    logic [WRITE_PORTS-1:0][GROUP_SYMS-1:0][2:0] warm_slot;
    logic [WRITE_PORTS-1:0][GROUP_SYMS-1:0][GROUP_SYMS-1:0] warm_pick;
    logic [OFFSET_W-1:0] w0_from;
    logic w0_from_low;  // below 16
    logic w0_from_before;  // below the base
    logic w0_from_in;
    logic [2:0] w0_from_offset;
    logic w0_from_end_in;
    logic [3:0] w0_from_end;
    logic w0_past_end;  // one place past the registered end
    logic [GROUP_SYMS-1:0] w0_slot_low;
    logic [GROUP_SYMS-1:0] w0_slot_before;
    logic [GROUP_SYMS-1:0] w0_slot_in;
    logic [GROUP_SYMS-1:0][2:0] w0_slot;
    logic [GROUP_SYMS-1:0] w0_slot_cold_last;
    logic [GROUP_SYMS-1:0] w0_slot_end_pos;
    logic [GROUP_SYMS-1:0] w0_slot_end_in;
    logic [GROUP_SYMS-1:0][3:0] w0_slot_end;
    logic [GROUP_SYMS-1:0][GROUP_SYMS-1:0] w0_pick;
    logic [GROUP_SYMS-1:0][GROUP_SYMS-1:0] w0_stage;  // slot takes the staged symbol i
    logic [GROUP_SYMS-1:0][3:0] w0_store;  // else its head store place
  } plan_t;

  function automatic plan_t plan_of(input logic [POS_W-1:0] first, input logic [OFFSET_W-1:0] from,
                                    input logic [POS_W-1:0] last_pos,
                                    input logic [GROUP_SYMS-1:0] stage_valid,
                                    input logic [GROUP_SYMS-1:0][3:0] stage_pos);
    plan_t result;
    logic [POS_W-1:0] warm_first;
    logic [POS_W-1:0] offset;
    result = '0;
    result.base_zero = first == '0;

    warm_first = (first[3:0] <= 4'd1) ? {first[POS_W-1:4], 4'd1} : {first[POS_W-1:4] + 1'b1, 4'd1};
    result.warm_offset = 4'(warm_first - first);
    result.warm_index = 5'(warm_first[POS_W-1:4]) + 5'd1;
    result.warm_index_ok = result.warm_index < 5'(WINDOWS);

    for (int unsigned j = 0; j < WRITE_PORTS; j++) begin
      logic [4:0] index;
      logic [POS_W-1:0] window_first;
      logic [POS_W-1:0] window_last;
      logic [POS_W-1:0] low;
      index = 5'(first[POS_W-1:4]) + 5'(j);
      window_first = {index[POS_W-5:0], 4'd0} - POS_W'(WT_WARM_SYMS);
      window_last = {index[POS_W-5:0], 4'd0} + POS_W'(WT_WARM_SYMS);
      low = (first > window_first) ? first : window_first;
      result.warm_port[j] = 2'(index % 5'(WRITE_PORTS));
      result.warm_in_range[j] = (index != '0) && (index < 5'(WINDOWS));
      result.warm_low_ok[j] = low <= window_last;
      offset = low - first;
      result.warm_low_in[j] = offset < POS_W'(GROUP_SYMS);
      result.warm_low[j] = offset[2:0];
      result.warm_mark_ok[j] = (first != '0) && (window_first < first) && (first <= window_last);
      result.warm_first_fill[j] = OFFSET_W'(low - window_first);
      result.warm_first_mark[j] = OFFSET_W'(first - window_first);
      result.warm_index_match[j] = result.warm_index == index;
      for (int unsigned s = 0; s < GROUP_SYMS; s++) begin
        logic [POS_W-1:0] pos;
        pos = low + POS_W'(s);
        offset = pos - first;
        result.warm_slot_ok[j][s] = pos <= window_last;
        result.warm_slot_last[j][s] = pos == window_last;
        result.warm_slot_in[j][s] = offset < POS_W'(GROUP_SYMS);
        result.warm_slot[j][s] = offset[2:0];
        result.warm_pick[j][s][offset[2:0]] = 1'b1;
      end
    end

    result.w0_from = from;
    result.w0_from_low = from < OFFSET_W'(WT_WIN_SYMS);
    result.w0_from_before = POS_W'(from) < first;
    offset = POS_W'(from) - first;
    result.w0_from_in = !result.w0_from_before && (offset < POS_W'(GROUP_SYMS));
    result.w0_from_offset = offset[2:0];
    result.w0_from_end_in = !result.w0_from_before && (offset <= POS_W'(GROUP_SYMS));
    result.w0_from_end = offset[3:0];
    result.w0_past_end = (POS_W'(from) == last_pos + 1'b1) && (last_pos < LAST_COLD_POS);
    for (int unsigned j = 0; j < GROUP_SYMS; j++) begin
      logic [POS_W-1:0] pos;
      pos = POS_W'(from) + POS_W'(j);
      offset = pos - first;
      result.w0_slot_low[j] = pos < POS_W'(WT_WIN_SYMS);
      result.w0_slot_before[j] = pos < first;
      result.w0_slot_in[j] = (pos >= first) && (offset < POS_W'(GROUP_SYMS));
      result.w0_slot[j] = offset[2:0];
      result.w0_slot_cold_last[j] = pos == LAST_COLD_POS;
      result.w0_slot_end_pos[j] = pos == last_pos;
      offset = pos + 1'b1 - first;
      result.w0_slot_end_in[j] = (pos + 1'b1 >= first) && (offset <= POS_W'(GROUP_SYMS));
      result.w0_slot_end[j] = offset[3:0];
      result.w0_store[j] = pos[3:0];
      if (result.w0_slot_in[j]) begin
        result.w0_pick[j][result.w0_slot[j]] = 1'b1;
      end else begin
        for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
          result.w0_stage[j][i] = stage_valid[i] && (stage_pos[i] == pos[3:0]);
        end
      end
    end
    return result;
  endfunction

  plan_t plan_start;
  plan_t plan_resume;
  plan_t plan;

  assign plan_start = plan_of('0, '0, end_pos, staged_valid, staged_pos);
  assign plan_resume = plan_of(next_pos, w0_next, end_pos, staged_valid, staged_pos);
  assign plan = start_now ? plan_start : plan_resume;

  // a place that the group's valid bits say is one past its last symbol
  function automatic logic at_end_of(input logic [3:0] offset, input logic [GROUP_SYMS:0] valid);
    logic [15:0] here;
    logic [15:0] prior;
    here  = 16'(valid);
    prior = {here[14:0], 1'b1};
    return !here[offset] && prior[offset];
  endfunction

  // WINDOW STARTS
  // Window k > 0 starts at position 16k-15, so at most one of them begins in a group.
  logic warm_in_group;
  logic warm_ready;
  logic w0_ready;
  logic w0_abandon;
  logic w0_want;
  logic start_warm;
  logic start_w0;

  assign warm_in_group = (plan.warm_offset < 4'(GROUP_SYMS)) && group_taken[plan.warm_offset[2:0]];

  // A window that begins in the last group never receives its reported positions, so it is
  // not started.
  assign warm_ready = warm_in_group && plan.warm_index_ok && !last_now;

  assign w0_ready = taken[0] && plan.base_zero;
  assign has_symbols = !plan.base_zero || taken[0];
  assign w0_abandon = w0_pending && !warm_ready && (32'(w0_wait) >= W0_WAIT_MAX);
  assign w0_want = (w0_pending || w0_ready) && !w0_abandon;

  assign request = warm_ready || w0_want;
  assign request_warm = warm_ready;
  assign request_image = start_now ? story_image : image;
  assign start_warm = warm_ready && grant;
  assign start_w0 = !warm_ready && w0_want && grant;

  // no-context report
  always_comb begin
    fail = (warm_ready && !grant) || w0_abandon;
    fail_stamp = w0_stamp;
    fail_delay = 16'(w0_wait);
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      if (warm_ready && (plan.warm_offset == 4'(i))) begin
        fail_stamp = group.stamp[i];
        fail_delay = '0;
      end
    end
  end
  assign fail_story = story_now;

  // WINDOW 0 WRITES
  // Window 0 reads from the head store so that it can catch up after a late start.
  logic w0_was_active;
  logic w0_can_start;
  logic [OFFSET_W-1:0] w0_from;
  logic w0_finished;
  logic w0_open;  // symbols of window 0 wait to be written
  logic w0_end_mark;  // end mark of a headline shorter than the window is due
  logic [GROUP_SYMS-1:0] w0_slot_valid;
  logic [OFFSET_W-1:0] w0_step;
  logic w0_last_in_write;
  write_t w0_write;

  assign w0_was_active = !start_now && (win_state[tag][0] == WIN_ACTIVE);
  assign w0_can_start = !warm_ready && w0_want;
  assign w0_from = plan.w0_from;
  assign w0_finished = !start_now && w0_done;
  assign w0_open = !w0_finished && plan.w0_from_low &&
      (plan.w0_from_before || (plan.w0_from_in && group_taken[plan.w0_from_offset]));

  // the end mark goes one place past the headline's last symbol
  always_comb begin
    logic past_end;
    if (last_now) begin
      past_end = plan.w0_from_end_in && at_end_of(plan.w0_from_end, taken) && plan.w0_from_low;
    end else begin
      past_end = plan.w0_past_end;
    end
    w0_end_mark = !w0_finished && !w0_open && ended_now && has_symbols && past_end;
  end

  always_comb begin
    w0_step = w0_open ? w0_from + OFFSET_W'(GROUP_SYMS) : w0_from + 1'b1;
    for (int j = GROUP_SYMS - 1; j >= 0; j--) begin
      w0_slot_valid[j] = plan.w0_slot_low[j] &&
          (plan.w0_slot_before[j] || (plan.w0_slot_in[j] && group_taken[plan.w0_slot[j]]));
      if (w0_open && !w0_slot_valid[j]) begin
        w0_step = w0_from + OFFSET_W'(j);
      end
    end
  end

  logic [GROUP_SYMS-1:0][GROUP_SYMS-1:0] w0_pick;
  held_sym_t [GROUP_SYMS-1:0] w0_held;

  always_comb begin
    w0_write = '0;
    w0_write.first = w0_from;
    w0_last_in_write = !w0_open;
    for (int unsigned j = 0; j < GROUP_SYMS; j++) begin
      w0_pick[j] = plan.w0_pick[j];
      w0_held[j] = '0;
      if (plan.w0_pick[j] == '0) begin
        w0_held[j] = head_store[plan.w0_store[j]];
      end
      for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
        if (plan.w0_stage[j][i]) begin
          w0_held[j] = staged[i];
        end
      end
      w0_write.sym[j].valid = w0_open && w0_slot_valid[j];
      w0_write.sym[j].last = plan.w0_slot_cold_last[j] || (last_now ?
          (plan.w0_slot_end_in[j] && at_end_of(plan.w0_slot_end[j], taken)) :
          (ended && !start_now && plan.w0_slot_end_pos[j]));
      w0_last_in_write = w0_last_in_write || (w0_write.sym[j].valid && w0_write.sym[j].last);
      if ((j == 0) && !w0_open) begin
        w0_write.sym[j].valid = 1'b1;
        w0_write.sym[j].last = 1'b1;
        w0_pick[j] = '0;
        w0_held[j] = '{symbol: WT_SYM_BLANK, d2_valid: 1'b0, d2_state: '0};
      end
    end
  end

  // WARM WINDOW WRITES
  // A group touches at most three windows k > 0, and window k always uses port k mod 3.
  logic [WRITE_PORTS-1:0][1:0] warm_port;
  logic [WRITE_PORTS-1:0] warm_due;  // window has symbols or an end mark here
  logic [WRITE_PORTS-1:0] warm_was_active;
  logic [WRITE_PORTS-1:0] warm_starts;
  logic [WRITE_PORTS-1:0][WT_CTX_W-1:0] warm_ctx;
  write_t [WRITE_PORTS-1:0] warm_write;
  logic [WRITE_PORTS-1:0][GROUP_SYMS-1:0][GROUP_SYMS-1:0] warm_pick;
  held_sym_t [WRITE_PORTS-1:0][GROUP_SYMS-1:0] warm_held;

  always_comb begin
    for (int unsigned j = 0; j < WRITE_PORTS; j++) begin
      logic [4:0] resumed;
      logic fill;
      logic dummy;

      fill = plan.warm_in_range[j] && plan.warm_low_ok[j] && plan.warm_low_in[j] &&
          group_taken[plan.warm_low[j]];
      dummy = plan.warm_in_range[j] && !taken[0] && last_now && plan.warm_mark_ok[j];

      warm_port[j] = plan.warm_port[j];
      warm_due[j] = fill || dummy;
      warm_starts[j] = warm_ready && plan.warm_index_match[j];

      // a window of the headline before a start is never active, so the table is read at the
      // registered position and the start flag comes last
      resumed = 5'(next_pos[POS_W-1:4]) + 5'(j);
      warm_was_active[j] = !start_now && (resumed < 5'(WINDOWS)) &&
          (win_state[tag][resumed[3:0]] == WIN_ACTIVE);
      warm_ctx[j] = win_ctx[tag][resumed[3:0]];

      warm_write[j] = '0;
      warm_write[j].first = fill ? plan.warm_first_fill[j] : plan.warm_first_mark[j];
      for (int unsigned s = 0; s < GROUP_SYMS; s++) begin
        logic reached;
        reached = plan.warm_slot_in[j][s] && group_taken[plan.warm_slot[j][s]];
        warm_pick[j][s] = plan.warm_pick[j][s];
        warm_held[j][s] = '0;
        warm_write[j].sym[s].valid = fill && plan.warm_slot_ok[j][s] && reached;
        warm_write[j].sym[s].last = plan.warm_slot_last[j][s] ||
            (last_now && reached && at_end_of(4'(plan.warm_slot[j][s]) + 4'd1, taken));
        if ((s == 0) && !fill) begin
          warm_write[j].sym[s].valid = 1'b1;
          warm_write[j].sym[s].last = 1'b1;
          warm_pick[j][s] = '0;
          warm_held[j][s] = '{symbol: WT_SYM_BLANK, d2_valid: 1'b0, d2_state: '0};
        end
      end
    end
  end

  // PORT CHOICE
  // Worked out for both grant outcomes, which the grant then selects, because the grant
  // settles late and the choice gates every write port.
  logic [1:0][WRITE_PORTS-1:0] outcome_warm_valid;
  logic [1:0][WRITE_PORTS-1:0] outcome_w0_port;
  logic [1:0] outcome_w0_written;
  logic [WRITE_PORTS-1:0] warm_valid;
  logic [WRITE_PORTS-1:0] w0_into;
  logic w0_written;
  logic [WT_CTX_W-1:0] w0_ctx;

  always_comb begin
    for (int unsigned outcome = 0; outcome < 2; outcome++) begin
      logic [WRITE_PORTS-1:0] port_used;
      logic port_found;
      logic w0_valid;
      port_used = '0;
      for (int unsigned j = 0; j < WRITE_PORTS; j++) begin
        outcome_warm_valid[outcome][j] = warm_due[j] &&
            (warm_was_active[j] || ((outcome == 1) && warm_starts[j]));
        if (outcome_warm_valid[outcome][j]) begin
          port_used[warm_port[j]] = 1'b1;
        end
      end
      w0_valid = (w0_was_active || ((outcome == 1) && w0_can_start)) && (w0_open || w0_end_mark);
      outcome_w0_port[outcome] = '0;
      port_found = 1'b0;
      for (int unsigned p = 0; p < WRITE_PORTS; p++) begin
        if (!port_used[p] && !port_found) begin
          port_found = 1'b1;
          outcome_w0_port[outcome][p] = w0_valid;
        end
      end
      outcome_w0_written[outcome] = w0_valid && port_found;
    end
  end

  assign warm_valid = outcome_warm_valid[grant];
  assign w0_into = outcome_w0_port[grant];
  assign w0_written = outcome_w0_written[grant];
  assign w0_ctx = start_w0 ? grant_ctx : win_ctx[tag][0];

  // WRITE PORTS
  // Each symbol of a port is one selection among the group's eight and a held one, so the
  // depth-2 results, which settle last, pass a single level of selection.
  write_t [WRITE_PORTS-1:0] port_write;

  always_comb begin
    for (int unsigned p = 0; p < WRITE_PORTS; p++) begin
      logic [GROUP_SYMS-1:0][GROUP_SYMS-1:0] pick;
      held_sym_t [GROUP_SYMS-1:0] held;
      port_write[p] = '0;
      pick = '0;
      held = '0;
      for (int unsigned j = 0; j < WRITE_PORTS; j++) begin
        if (warm_valid[j] && (warm_port[j] == 2'(p))) begin
          port_write[p] = warm_write[j];
          port_write[p].valid = 1'b1;
          port_write[p].ctx = (start_warm && warm_starts[j]) ? grant_ctx : warm_ctx[j];
          pick = warm_pick[j];
          held = warm_held[j];
        end
      end
      if (w0_into[p]) begin
        port_write[p] = w0_write;
        port_write[p].valid = 1'b1;
        port_write[p].ctx = w0_ctx;
        pick = w0_pick;
        held = w0_held;
      end
      for (int unsigned s = 0; s < GROUP_SYMS; s++) begin
        held_sym_t entry;
        entry = held[s];
        for (int unsigned k = 0; k < GROUP_SYMS; k++) begin
          entry = entry | (pick[s][k] ? incoming[k] : '0);
        end
        port_write[p].sym[s].symbol   = entry.symbol;
        port_write[p].sym[s].d2_valid = entry.d2_valid;
        port_write[p].sym[s].d2_state = entry.d2_state;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_write <= '0;
    end else begin
      win_write <= port_write;
    end
  end

  // WARM-UP-ONLY WINDOW
  // A window k > 0 still running when the headline ends before 16k reports nothing.
  logic [4:0] spare_index;

  assign spare_index = 5'(end_now[POS_W-1:4]) + 5'd1;

  always_comb begin
    warm_only = last_now && has_symbols && (end_now[3:0] != '0) &&
        (spare_index < 5'(WINDOWS)) && !start_now &&
        (win_state[tag][spare_index[3:0]] == WIN_ACTIVE);
    warm_only_ctx = win_ctx[tag][spare_index[3:0]];
  end

  // HEADLINE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headline_active <= 1'b0;
      tag <= 1'b0;
      image <= 1'b0;
      story_number <= '0;
      next_pos <= '0;
      prev_symbol <= '0;
      ended <= 1'b0;
      end_pos <= '0;
      w0_pending <= 1'b0;
      w0_wait <= '0;
      w0_stamp <= '0;
      w0_next <= '0;
      w0_done <= 1'b0;
    end else begin
      if (start_now) begin
        headline_active <= !last_now;
        tag <= tag_now;
        image <= story_image;
        story_number <= group.story;
      end else if (last_now) begin
        headline_active <= 1'b0;
      end

      if (accept) begin
        next_pos <= received;
        ended <= ended_now;
        end_pos <= end_now;
      end

      for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
        if (NUM_W'(i) < sym_count) begin
          prev_symbol <= group.symbol[i];
        end
      end

      // cycles since window 0 became ready, saturated at the limit
      w0_pending <= w0_want && !start_w0;
      if (!(w0_want && !start_w0)) begin
        w0_wait <= '0;
      end else if (32'(w0_wait) < W0_WAIT_MAX) begin
        w0_wait <= w0_wait + 1'b1;
      end
      if (w0_ready) begin
        w0_stamp <= group.stamp[0];
      end

      w0_next <= w0_written ? w0_step : w0_from;
      w0_done <= w0_finished || (w0_written && w0_last_in_write);
    end
  end

  // head store
  // A group reaches the store one cycle late through a stage register, so the depth-2 results
  // go straight into a register. A read in that cycle takes them from the stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged <= '0;
      staged_valid <= '0;
      staged_pos <= '0;
    end else begin
      for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
        logic [POS_W-1:0] pos;
        pos = base + POS_W'(i);
        staged[i] <= incoming[i];
        staged_valid[i] <= taken[i] && (pos < POS_W'(WT_WIN_SYMS));
        staged_pos[i] <= pos[3:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < WT_WIN_SYMS; p++) begin
        head_store[p] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
        if (staged_valid[i]) begin
          head_store[staged_pos[i]] <= staged[i];
        end
      end
    end
  end

  // window table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned k = 0; k < WINDOWS; k++) begin
          win_state[t][k] <= WIN_NONE;
          win_ctx[t][k]   <= '0;
          win_rbuf[t][k]  <= '0;
        end
      end
    end else begin
      if (start_now) begin
        for (int unsigned k = 0; k < WINDOWS; k++) begin
          win_state[tag_now][k] <= WIN_NONE;
        end
      end
      if (w0_ready) begin
        win_state[tag_now][0] <= WIN_PENDING;
      end
      if (w0_abandon) begin
        win_state[tag_now][0] <= WIN_LOST;
      end
      if (start_w0) begin
        win_state[tag_now][0] <= WIN_ACTIVE;
        win_ctx[tag_now][0]   <= grant_ctx;
        win_rbuf[tag_now][0]  <= grant_rbuf;
      end
      if (warm_ready) begin
        win_state[tag_now][plan.warm_index[3:0]] <= grant ? WIN_ACTIVE : WIN_LOST;
        win_ctx[tag_now][plan.warm_index[3:0]]   <= grant_ctx;
        win_rbuf[tag_now][plan.warm_index[3:0]]  <= grant_rbuf;
      end
    end
  end

  assign headline_image = image;

  // STAMP CHANGES
  // Worked out here for the beat map, which then closes entries without comparing stamps in
  // its chain. The first symbol is compared with the last symbol taken before the group.
  wt_stamp_t last_taken_stamp;
  wt_stamp_t end_stamp;
  logic [GROUP_SYMS-1:0] stamp_new;
  logic end_same;

  always_comb begin
    end_stamp = last_taken_stamp;
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      stamp_new[i] = group.stamp[i] != ((i == 0) ? last_taken_stamp : group.stamp[(i+GROUP_SYMS-1)%GROUP_SYMS]);
      if (NUM_W'(i) < sym_count) begin
        end_stamp = group.stamp[i];
      end
    end
    end_same = end_stamp == group.last_stamp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken_stamp <= '0;
    end else begin
      last_taken_stamp <= end_stamp;
    end
  end

  // BEAT MAP
  logic [1:0][WINDOWS-1:0] win_known;
  logic [1:0][WINDOWS-1:0] win_pending;
  logic [1:0][WINDOWS-1:0] win_active;
  logic [1:0][WINDOWS-1:0][WT_RBUF_W-1:0] win_rbuf_flat;

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned k = 0; k < WINDOWS; k++) begin
        win_known[t][k] = win_state[t][k] != WIN_NONE;
        win_pending[t][k] = win_state[t][k] == WIN_PENDING;
        win_active[t][k] = win_state[t][k] == WIN_ACTIVE;
        win_rbuf_flat[t][k] = win_rbuf[t][k];
      end
    end
  end

  wt_disp_map #(
      .sym_group_t(sym_group_t),
      .beat_map_t (beat_map_t),
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .group_in(group),
      .sym_count_in(sym_count),
      .taken_in(taken[GROUP_SYMS-1:0]),
      .start_now_in(start_now),
      .last_now_in(last_now),
      .base_in(base),
      .tag_in(tag),
      .tag_now_in(tag_now),
      .story_now_in(story_now),
      .stamp_new_in(stamp_new),
      .end_same_in(end_same),
      .win_known(win_known),
      .win_pending(win_pending),
      .win_active(win_active),
      .win_rbuf(win_rbuf_flat),
      .beat_map(beat_map)
  );

  // ASSERTIONS
  a_group_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((group.valid + 8'd1) & group.valid) == '0)
  else $error("wt_disp_lane: symbol group not packed from symbol 0");

  a_group_in_headline :
  assert property (@(posedge clk) disable iff (!rst_n) (group.valid != '0) || group.last |-> accept)
  else $error("wt_disp_lane: symbols outside a headline");

  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(received) <= 2 ** WT_POS_W)
  else $error("wt_disp_lane: headline longer than 256 symbols");

  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) start_now |-> !headline_active)
  else $error("wt_disp_lane: headline start before the previous headline ended");

  a_lookup_image :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> lookup_image == request_image)
  else $error("wt_disp_lane: depth-2 lookup on another image than the headline's");

  a_w0_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now |-> !w0_pending && (w0_done || (win_state[tag][0] != WIN_ACTIVE)))
  else $error("wt_disp_lane: window 0 of the previous headline still open at a start");

  a_w0_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w0_was_active || start_w0) && w0_end_mark |-> w0_written)
  else $error("wt_disp_lane: no write port for the end mark of window 0");

endmodule
