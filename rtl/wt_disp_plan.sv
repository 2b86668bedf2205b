// Window writes of one dispatcher lane: group plan, head store and write port choice.
module wt_disp_plan
  import wt_pkg::*;
#(
    parameter type win_write_t = wt_win_write_t,
    localparam int unsigned WRITE_PORTS = 3,
    localparam int unsigned GROUP_SYMS = 8,
    localparam int unsigned WINDOWS = 16,
    localparam int unsigned POS_W = WT_POS_W + 1  // counts to 256
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // group and its depth-2 results
    input wt_sym_t   [GROUP_SYMS-1:0] symbol,
    input logic      [GROUP_SYMS-1:0] d2_hit,
    input wt_state_t [GROUP_SYMS-1:0] d2_state,
    input logic      [  GROUP_SYMS:0] taken,       // symbols taken by the headline, top bit clear
    input logic                       start_now,
    input logic                       last_now,
    input logic                       has_symbols,

    // headline
    input logic [POS_W-1:0] base,       // position of the group's first symbol
    input logic [POS_W-1:0] next_pos,
    input logic             ended,
    input logic             ended_now,
    input logic [POS_W-1:0] end_pos,

    // window table of both tags
    input logic                             tag,
    input logic [         1:0][WINDOWS-1:0] win_active,
    input logic [WT_CTX_W-1:0]              win_ctx   [2][WINDOWS],

    // plan for the window starts
    output logic       base_zero,
    output logic [3:0] warm_offset,
    output logic [3:0] warm_index,
    output logic       warm_index_ok,

    // window starts
    input logic                warm_ready,
    input logic                w0_want,
    input logic                start_warm,
    input logic                start_w0,
    input logic                grant,
    input logic [WT_CTX_W-1:0] grant_ctx,

    output logic                         w0_done,
    output win_write_t [WRITE_PORTS-1:0] win_write
);

  localparam int unsigned OFFSET_W = $clog2(WT_WIN_BUF);
  localparam int unsigned INDEX_W = 5;
  localparam logic [POS_W-1:0] LAST_COLD_POS = POS_W'(WT_WIN_SYMS - 1);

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

  // write port of every window index
  typedef logic [2**INDEX_W-1:0][1:0] port_table_t;

  function automatic port_table_t port_table_of();
    port_table_t table_out;
    for (int unsigned index = 0; index < 2 ** INDEX_W; index++) begin
      table_out[index] = 2'(index % WRITE_PORTS);
    end
    return table_out;
  endfunction

  localparam port_table_t PORT_OF_WINDOW = port_table_of();

  // window 0 cursor
  logic [OFFSET_W-1:0] w0_next;

  // head store
  held_sym_t [GROUP_SYMS-1:0] incoming;
  held_sym_t head_store[WT_WIN_SYMS];
  held_sym_t [GROUP_SYMS-1:0] staged;  // last group on its way into the head store
  logic [GROUP_SYMS-1:0] staged_valid;
  logic [GROUP_SYMS-1:0][3:0] staged_pos;

  logic [GROUP_SYMS-1:0] group_taken;

  assign group_taken = taken[GROUP_SYMS-1:0];

  always_comb begin
    for (int unsigned i = 0; i < GROUP_SYMS; i++) begin
      incoming[i] = '{symbol: symbol[i], d2_valid: d2_hit[i], d2_state: d2_state[i]};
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
    logic [INDEX_W-1:0] warm_index;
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
    result.warm_index = INDEX_W'(warm_first[POS_W-1:4]) + INDEX_W'(1);
    result.warm_index_ok = result.warm_index < INDEX_W'(WINDOWS);

    for (int unsigned j = 0; j < WRITE_PORTS; j++) begin
      logic [INDEX_W-1:0] index;
      logic [  POS_W-1:0] window_first;
      logic [  POS_W-1:0] window_last;
      logic [  POS_W-1:0] low;
      index = INDEX_W'(first[POS_W-1:4]) + INDEX_W'(j);
      window_first = {index[POS_W-5:0], 4'd0} - POS_W'(WT_WARM_SYMS);
      window_last = {index[POS_W-5:0], 4'd0} + POS_W'(WT_WARM_SYMS);
      low = (first > window_first) ? first : window_first;
      result.warm_port[j] = PORT_OF_WINDOW[index];
      result.warm_in_range[j] = (index != '0) && (index < INDEX_W'(WINDOWS));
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

  assign base_zero = plan.base_zero;
  assign warm_offset = plan.warm_offset;
  assign warm_index = plan.warm_index[3:0];
  assign warm_index_ok = plan.warm_index_ok;

  // a place that the group's valid bits say is one past its last symbol
  function automatic logic at_end_of(input logic [3:0] offset, input logic [GROUP_SYMS:0] valid);
    logic [15:0] here;
    logic [15:0] prior;
    here  = 16'(valid);
    prior = {here[14:0], 1'b1};
    return !here[offset] && prior[offset];
  endfunction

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

  assign w0_was_active = !start_now && win_active[tag][0];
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
      logic [INDEX_W-1:0] resumed;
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
      resumed = INDEX_W'(next_pos[POS_W-1:4]) + INDEX_W'(j);
      warm_was_active[j] = !start_now && (resumed < INDEX_W'(WINDOWS)) &&
          win_active[tag][resumed[3:0]];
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

  // WINDOW 0 CURSOR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_next <= '0;
      w0_done <= 1'b0;
    end else begin
      w0_next <= w0_written ? w0_step : w0_from;
      w0_done <= w0_finished || (w0_written && w0_last_in_write);
    end
  end

  // HEAD STORE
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

  // ASSERTIONS
  a_w0_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w0_was_active || start_w0) && w0_end_mark |-> w0_written)
  else $error("wt_disp_plan: no write port for the end mark of window 0");

endmodule
