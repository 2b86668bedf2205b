// Line-side registers: table loader, active settings, counters, event arbiter and register reads.
module wt_csr_line
  import wt_pkg::*;
#(
    parameter type twr_t = wt_twr_t,
    parameter type event_req_t = wt_event_req_t,
    parameter type event_t = wt_event_t,
    parameter type rec_t,
    parameter type cmd_t,
    parameter int unsigned COUNT_SOURCES = 8,
    parameter int unsigned EVENT_SOURCES = 4,
    parameter int unsigned EVENT_LEVEL_W = 4,
    parameter int unsigned COMMIT_GUARD = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cross_rst_n,  // low while the crossings are down
    input logic cross_clear,  // clear the crossing outputs, crossings down
    input logic host_up,      // host domain out of reset, synchronized

    // LOADER RECORDS
    input  logic rec_valid,
    input  rec_t rec_data,
    output logic rec_pop,

    // COMMANDS
    input logic cmd_valid,
    input cmd_t cmd_data,

    // REGISTER READS
    input  logic        read_valid,
    input  logic [15:0] read_offset,
    output logic        reply_valid,
    output logic [63:0] reply_data,
    input  logic        reply_ready,
    output logic        applied_toggle,

    // EVENTS TO THE HOST
    output logic                       event_push,
    output event_t                     event_data,
    input  logic   [EVENT_LEVEL_W-1:0] event_free,

    // UNITS
    input  wt_busy_t                                               busy,
    input  logic         [COUNT_SOURCES-1:0][WT_COUNTERS-1:0][1:0] count,
    input  logic         [              1:0]                       capture_drops,
    input  event_req_t   [EVENT_SOURCES-1:0]                       events,
    input  logic         [     WT_RULES-1:0]                       armed,
    input  logic                                                   kill_active,
    output twr_t                                                   twr,
    output wt_ver_t                                                ver,
    output wt_settings_t                                           settings,
    output logic         [     WT_RULES-1:0]                       arm,
    output logic                                                   kill_set,
    output logic                                                   kill_clear,
    output logic                                                   rule_enable
);

  localparam int unsigned GUARD_W = $clog2(COMMIT_GUARD + 1);
  localparam int unsigned FILTER_W = $bits(wt_filter_t);
  localparam int unsigned COMMIT_W = $bits(wt_commit_t);
  localparam int unsigned ARM_WORDS = WT_RULES / 64;
  localparam int unsigned LINE_COUNTERS = int'(WT_CNT_TRESET);
  localparam int unsigned EVENT_SEL_W = (EVENT_SOURCES > 1) ? $clog2(EVENT_SOURCES) : 1;
  localparam int unsigned DROP_MAX = 3 * EVENT_SOURCES;
  localparam int unsigned DROP_W = $clog2(DROP_MAX + 1);
  localparam int unsigned INCREMENT_W = $clog2(3 * COUNT_SOURCES + DROP_MAX + 3 + 1);
  localparam int unsigned FIFO_MARGIN = 2;

  // LOADER
  wt_busy_t busy_q;
  logic head_setting;
  logic head_commit;
  logic head_table;
  logic table_known;
  logic shadow_busy;
  logic table_go;
  logic commit_go;
  logic setting_go;
  logic twr_valid_q;
  logic [GUARD_W-1:0] guard;
  wt_commit_t commit;
  wt_settings_t staged;

  assign head_setting = rec_data.setting;
  assign head_commit = !rec_data.setting && rec_data.table_id == WT_TBL_COMMIT;
  assign head_table = !rec_data.setting && !head_commit;
  assign table_known = rec_data.table_id <= WT_TBL_TDATA;
  assign commit = wt_commit_t'(rec_data.data[COMMIT_W-1:0]);

  // A write to the shadow version waits while an older story still reads it
  always_comb begin
    case (rec_data.table_id)
      WT_TBL_MAP: shadow_busy = busy_q.map[!ver.map];
      WT_TBL_ROOT, WT_TBL_D2, WT_TBL_BUCKET, WT_TBL_OUTPUT: shadow_busy = busy_q.image[!ver.image];
      WT_TBL_RULE: shadow_busy = busy_q.rules[!ver.rules];
      WT_TBL_TDESC, WT_TBL_TDATA: shadow_busy = busy_q.tmpl[!ver.tmpl];
      WT_TBL_COMMIT: shadow_busy = 1'b0;
      default: shadow_busy = 1'b0;
    endcase
  end

  // A commit waits two quiet cycles, so every unit has written the last record before the flip.
  // After it, table records wait COMMIT_GUARD cycles, so stories that latched the old version
  // before the flip have raised their busy bits.
  assign table_go = rec_valid && head_table && (!table_known || (!shadow_busy && guard == '0));
  assign commit_go = rec_valid && head_commit && !twr.valid && !twr_valid_q;
  assign setting_go = rec_valid && head_setting;
  assign rec_pop = table_go || commit_go || setting_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      twr <= '0;
      twr_valid_q <= 1'b0;
      guard <= '0;
    end else begin
      busy_q <= busy;
      twr_valid_q <= twr.valid;
      twr.valid <= table_go && table_known;
      if (table_go) begin
        twr.table_id <= rec_data.table_id;
        twr.addr <= rec_data.addr;
        twr.data <= rec_data.data;
      end
      if (commit_go) begin
        guard <= GUARD_W'(COMMIT_GUARD);
      end else if (guard != '0) begin
        guard <= guard - 1'b1;
      end
    end
  end

  // ACTIVE SETTINGS
  logic [31:0] applied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ver <= '0;
      settings <= '0;
      rule_enable <= 1'b0;
      staged <= '0;
      applied <= '0;
    end else begin
      if (commit_go) begin
        ver <= ver ^ commit.flip;
        rule_enable <= 1'b1;
        applied <= applied + 32'd1;
        if (commit.settings) begin
          settings <= staged;
        end
      end
      if (setting_go) begin
        if (rec_data.addr == WT_REG_ORDER_ID) begin
          staged.order_id_base <= rec_data.data;
        end
        if (rec_data.addr == WT_REG_CAPS) begin
          staged.story_cap  <= rec_data.data[7:0];
          staged.second_cap <= rec_data.data[31:16];
        end
        if (rec_data.addr[15:7] == WT_REG_FILTER[15:7]) begin
          staged.filter[rec_data.addr[6:3]] <= wt_filter_t'(rec_data.data[FILTER_W-1:0]);
        end
      end
    end
  end

  // Each applied commit flips this level for the host's pending flag. The host samples it, so
  // it holds through a reset and is cleared by the reset handshake.
  always_ff @(posedge clk) begin
    if (cross_clear) begin
      applied_toggle <= 1'b0;
    end else if (commit_go) begin
      applied_toggle <= !applied_toggle;
    end
  end

  // COMMANDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm <= '0;
      kill_set <= 1'b0;
      kill_clear <= 1'b0;
    end else begin
      arm <= cmd_valid ? cmd_data.arm : '0;
      kill_set <= cmd_valid && cmd_data.kill_set;
      kill_clear <= cmd_valid && cmd_data.kill_clear;
    end
  end

  // EVENT QUEUES
  // Two records per source. While the host is in reset every record is dropped and counted.
  event_t queue_data[EVENT_SOURCES][2];
  logic [1:0] queue_count[EVENT_SOURCES];
  logic queue_head[EVENT_SOURCES];
  logic [EVENT_SOURCES-1:0] queue_ready;
  logic [EVENT_SOURCES-1:0] grant;
  logic [EVENT_SOURCES-1:0] arrive;
  logic [EVENT_SOURCES-1:0] accept;
  logic [DROP_W-1:0] drops;
  logic [EVENT_SEL_W-1:0] last_grant;
  logic [EVENT_SEL_W-1:0] select;
  logic grant_any;

  always_comb begin
    drops = '0;
    for (int unsigned s = 0; s < EVENT_SOURCES; s++) begin
      arrive[s] = events[s].valid;
      queue_ready[s] = queue_count[s] != 2'd0;
      accept[s] = host_up && arrive[s] && (queue_count[s] - 2'(grant[s]) < 2'd2);
      if (!host_up) begin
        drops = drops + DROP_W'(queue_count[s]) + DROP_W'(arrive[s]);
      end else if (arrive[s] && !accept[s]) begin
        drops = drops + 1'b1;
      end
    end
  end

  // Round robin from the source after the last grant
  always_comb begin
    logic found;
    logic [EVENT_SEL_W:0] index;
    found  = 1'b0;
    select = '0;
    for (int unsigned i = 0; i < EVENT_SOURCES; i++) begin
      index = (EVENT_SEL_W + 1)'(last_grant) + (EVENT_SEL_W + 1)'(i + 1);
      if (index >= (EVENT_SEL_W + 1)'(EVENT_SOURCES)) begin
        index = index - (EVENT_SEL_W + 1)'(EVENT_SOURCES);
      end
      if (!found && queue_ready[index[EVENT_SEL_W-1:0]]) begin
        found  = 1'b1;
        select = index[EVENT_SEL_W-1:0];
      end
    end
    grant_any = found && host_up && event_free >= EVENT_LEVEL_W'(FIFO_MARGIN);
    grant = '0;
    grant[select] = grant_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < EVENT_SOURCES; s++) begin
        queue_count[s] <= '0;
        queue_head[s]  <= 1'b0;
      end
      last_grant <= '0;
      event_push <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < EVENT_SOURCES; s++) begin
        if (!host_up) begin
          queue_count[s] <= '0;
        end else begin
          queue_count[s] <= queue_count[s] - 2'(grant[s]) + 2'(accept[s]);
          queue_head[s]  <= queue_head[s] ^ grant[s];
        end
      end
      if (grant_any) begin
        last_grant <= select;
      end
      event_push <= grant_any;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < EVENT_SOURCES; s++) begin
      if (accept[s]) begin
        queue_data[s][queue_head[s]^queue_count[s][0]] <= events[s].event_rec;
      end
    end
    if (grant_any) begin
      event_data <= queue_data[select][queue_head[select]];
    end
  end

  // COUNTERS
  // Counters from 30 up are not kept in the line domain, so their inputs are ignored.
  // Each counter is two 32-bit halves with the carry between them registered, to keep the
  // increment inside the line clock. The count is {high, low} plus the carry at bit 32.
  logic [INCREMENT_W-1:0] increment[LINE_COUNTERS];
  logic [31:0] counter_low[LINE_COUNTERS];
  logic [31:0] counter_high[LINE_COUNTERS];
  logic [LINE_COUNTERS-1:0] counter_carry;
  logic unused_counts;

  always_comb begin
    logic folded;
    folded = 1'b0;
    for (int unsigned s = 0; s < COUNT_SOURCES; s++) begin
      for (int unsigned c = LINE_COUNTERS; c < WT_COUNTERS; c++) begin
        folded = folded ^ (^count[s][c]);
      end
    end
    unused_counts = folded;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < LINE_COUNTERS; c++) begin
        increment[c] <= '0;
        counter_low[c] <= '0;
        counter_high[c] <= '0;
      end
      counter_carry <= '0;
    end else begin
      for (int unsigned c = 0; c < LINE_COUNTERS; c++) begin
        logic [INCREMENT_W-1:0] sum;
        sum = '0;
        for (int unsigned s = 0; s < COUNT_SOURCES; s++) begin
          sum = sum + INCREMENT_W'(count[s][c]);
        end
        if (c == 32'(WT_CNT_EVENTS_DROPPED)) begin
          sum = sum + INCREMENT_W'(drops);
        end
        if (c == 32'(WT_CNT_CAPTURE_DROPPED)) begin
          sum = sum + INCREMENT_W'(capture_drops);
        end
        increment[c] <= sum;
        {counter_carry[c], counter_low[c]} <= 33'(counter_low[c]) + 33'(increment[c]);
        counter_high[c] <= counter_high[c] + 32'(counter_carry[c]);
      end
    end
  end

  // REGISTER READS
  // Both halves of a counter and its carry are sampled in the read cycle and the carry is added
  // in the next, so a read gives the count of that cycle and is never torn.
  logic [WT_RULES-1:0] armed_q;
  logic kill_active_q;
  logic [63:0] read_value;
  logic read_carry;
  logic read_pending;
  logic [63:0] sample_value;
  logic sample_carry;

  always_comb begin
    read_value = '0;
    read_carry = 1'b0;
    if (read_offset >= WT_REG_COUNTER && read_offset < WT_REG_COUNTER + 16'(LINE_COUNTERS * 8)) begin
      for (int unsigned c = 0; c < LINE_COUNTERS; c++) begin
        if (read_offset[7:3] == 5'(c)) begin
          read_value = {counter_high[c], counter_low[c]};
          read_carry = counter_carry[c];
        end
      end
    end else if (read_offset[15:5] == WT_REG_ARM[15:5]) begin
      read_value = armed_q[{read_offset[4:3], 6'd0}+:64];
    end else if (read_offset == WT_REG_ACTIVE) begin
      read_value = 64'(ver);
    end else if (read_offset == WT_REG_COMMIT_COUNT) begin
      read_value = 64'(applied);
    end else if (read_offset == WT_REG_KILL) begin
      read_value = 64'(kill_active_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      kill_active_q <= 1'b0;
    end else begin
      armed_q <= armed;
      kill_active_q <= kill_active;
    end
  end

  always_ff @(posedge clk or negedge cross_rst_n) begin
    if (!cross_rst_n) begin
      read_pending <= 1'b0;
      sample_value <= '0;
      sample_carry <= 1'b0;
      reply_valid  <= 1'b0;
      reply_data   <= '0;
    end else begin
      read_pending <= read_valid;
      if (read_valid) begin
        sample_value <= read_value;
        sample_carry <= read_carry;
      end
      if (read_pending) begin
        reply_valid <= 1'b1;
        reply_data  <= {sample_value[63:32] + 32'(sample_carry), sample_value[31:0]};
      end else if (reply_ready) begin
        reply_valid <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  if (ARM_WORDS != 4) begin : g_arm_check
    $error("wt_csr_line: the ARM window holds four words");
  end

  a_twr_shadow_only :
  assert property (@(posedge clk) disable iff (!rst_n) table_go && table_known |-> !shadow_busy)
  else $error("wt_csr_line: table write to a version in use");

  a_commit_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) commit_go |-> !twr.valid && !twr_valid_q)
  else $error("wt_csr_line: commit applied with a table write in flight");

  a_no_write_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_go |=> !twr.valid ##1 !twr.valid)
  else $error("wt_csr_line: table write inside the commit guard");

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) event_push |->
                   event_free != '0)
  else $error("wt_csr_line: event pushed without room");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("wt_csr_line: more than one event source granted");

  a_grant_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~queue_ready) == '0)
  else $error("wt_csr_line: empty event queue granted");

  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) read_valid |->
                   !reply_valid && !read_pending)
  else $error("wt_csr_line: register read while a reply is waiting");

  // An unsplit 64-bit count beside each counter, which the two halves and the carry must equal,
  // and which a read of the counter must return
  for (genvar c = 0; c < LINE_COUNTERS; c++) begin : g_counter_assert
    logic [63:0] count_reference;
    logic [63:0] read_reference;
    logic [ 1:0] read_check;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_reference <= '0;
      end else begin
        count_reference <= count_reference + 64'(increment[c]);
      end
    end

    always_ff @(posedge clk or negedge cross_rst_n) begin
      if (!cross_rst_n) begin
        read_check <= '0;
        read_reference <= '0;
      end else begin
        read_check <= {
          read_check[0], read_valid && read_offset[15:3] == WT_REG_COUNTER[15:3] + 13'(c)
        };
        if (read_valid) begin
          read_reference <= count_reference;
        end
      end
    end

    a_counter_split :
    assert property (@(posedge clk) disable iff (!rst_n)
                     {counter_high[c], counter_low[c]} + {31'd0, counter_carry[c], 32'd0} ==
                     count_reference)
    else $error("wt_csr_line: split counter differs from a 64-bit count");

    a_counter_read :
    assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n)
                     read_check[1] |-> reply_data == read_reference)
    else $error("wt_csr_line: counter read differs from the count of its read cycle");
  end

  for (genvar s = 0; s < EVENT_SOURCES; s++) begin : g_queue_assert
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[s] <= 2'd2)
    else $error("wt_csr_line: event queue over two records");
  end

endmodule
