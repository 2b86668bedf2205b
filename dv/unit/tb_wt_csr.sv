// Unit testbench of wt_csr on a 250 MHz host clock and a 390.625 MHz line clock.
module tb_wt_csr;
  import wt_pkg::*;

  localparam int unsigned COUNT_SOURCES = 3;
  localparam int unsigned EVENT_SOURCES = 3;
  localparam int unsigned BAR0_ADDR_W = 14;
  localparam logic [63:0] BAR_BASE = 64'h0000_00f0_1234_c000;
  localparam realtime HOST_HALF = 2.0ns;
  localparam realtime LINE_HALF = 1.28ns;
  localparam realtime LINE_OFFSET = 0.333ns;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned FILTER_W = $bits(wt_filter_t);
  localparam logic [15:0] COMPLETER_ID = 16'h0a10;
  localparam int unsigned LINE_COUNTERS = 30;
  localparam int unsigned STORY_BUSY_DELAY = 3;  // story start to its busy bits

  // Registers of the specification that the package does not name
  localparam logic [15:0] REG_EVENT_STATUS = 16'h0500;
  localparam logic [15:0] REG_EVENT_DATA = 16'h0508;
  localparam logic [15:0] REG_EVENT_LAST = 16'h0538;
  localparam logic [15:0] DMA_END = 16'h3000;

  // STATUS, KILL and LOADER bits
  localparam int unsigned ST_LINE_READY = 0;
  localparam int unsigned ST_RULES_ENABLED = 1;
  localparam int unsigned ST_PENDING = 2;
  localparam int unsigned ST_OVERRUN = 3;
  localparam int unsigned ST_BAD_ACCESS = 4;
  localparam int unsigned KILL_PIN = 2;
  localparam logic [63:0] LOADER_RESUME = 64'd2;

  // CLOCKS AND RESETS
  logic clk_host;
  logic clk;
  logic rst_host_n;
  logic rst_n;

  initial begin
    clk_host = 1'b0;
    forever #(HOST_HALF) clk_host = !clk_host;
  end

  initial begin
    clk = 1'b0;
    #(LINE_OFFSET);
    forever #(LINE_HALF) clk = !clk;
  end

  // DEVICE UNDER TEST
  wt_req_beat_t cq;
  logic cq_ready;
  wt_cpl_beat_t cc;
  logic cc_ready;
  wt_link_t link;
  wt_twr_t twr;
  wt_ver_t ver;
  wt_settings_t settings;
  logic [WT_RULES-1:0] arm;
  logic kill_set;
  logic kill_clear;
  logic rule_enable;
  wt_busy_t busy;
  logic [COUNT_SOURCES-1:0][WT_COUNTERS-1:0][1:0] count;
  wt_event_req_t [EVENT_SOURCES-1:0] events;
  logic [WT_RULES-1:0] armed;
  logic kill_active;
  logic kill_pin;
  wt_reg_req_t reg_req;
  wt_reg_rsp_t reg_rsp;
  wt_stream_t h2c_table;
  logic h2c_table_ready;
  wt_stream_t c2h_event;
  logic c2h_event_ready;
  wt_stream_t c2h_capture;
  logic c2h_capture_ready;
  logic err_event;
  wt_story_rec_t [1:0] story;
  wt_lane_beat_t [1:0] lane_beat;
  wt_verdict_t [1:0] verdict;

  wt_csr #(
      .COUNT_SOURCES(COUNT_SOURCES),
      .EVENT_SOURCES(EVENT_SOURCES),
      .BAR0_ADDR_W  (BAR0_ADDR_W)
  ) u_dut (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .cq(cq),
      .cq_ready(cq_ready),
      .cc(cc),
      .cc_ready(cc_ready),
      .link(link),
      .clk(clk),
      .rst_n(rst_n),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .arm(arm),
      .kill_set(kill_set),
      .kill_clear(kill_clear),
      .rule_enable(rule_enable),
      .busy(busy),
      .count(count),
      .events(events),
      .armed(armed),
      .kill_active(kill_active),
      .kill_pin(kill_pin),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .h2c_table(h2c_table),
      .h2c_table_ready(h2c_table_ready),
      .c2h_event(c2h_event),
      .c2h_event_ready(c2h_event_ready),
      .c2h_capture(c2h_capture),
      .c2h_capture_ready(c2h_capture_ready),
      .err_event(err_event),
      .story(story),
      .lane_beat(lane_beat),
      .verdict(verdict)
  );

  // RESULTS
  int errors = 0;
  int checks = 0;
  string first_error = "";
  longint host_cycle = 0;
  longint line_cycle = 0;

  // HOST MODEL
  // Host registers as the host sees them, updated in request order
  logic [63:0] m_order_id;
  logic [7:0] m_story_cap;
  logic [15:0] m_second_cap;
  logic [63:0] m_filter[WT_FILTERS];
  logic [3:0] m_tw_table;
  logic [15:0] m_tw_addr;
  logic [31:0] m_tw_low;
  logic [4:0] m_commit_written;
  logic [1:0] m_control;
  logic [63:0] m_dma[int];  // DMA and MSI-X registers as the responder holds them
  bit m_held;
  bit m_held_known;
  int m_discarded;
  bit m_bad_access;
  bit m_overrun;
  bit m_pending;  // a commit issued and not yet seen applied
  int m_applied;  // commits applied since the line reset
  int m_line_resets;  // line resets seen since the host reset
  bit m_line_resets_known = 1'b1;
  logic [WT_RULES-1:0] arm_allowed;  // written since the last line reset
  logic [WT_RULES-1:0] arm_required;  // written since the last reset of either domain

  // Line state expected after every commit queued so far
  wt_ver_t m_line_ver;
  wt_settings_t m_line_settings;

  typedef struct {
    bit commit;
    bit optional;  // may be lost to a host reset
    wt_table_e table_id;
    logic [15:0] addr;
    logic [63:0] data;
    wt_ver_t ver;
    wt_settings_t settings;
  } line_exp_t;

  line_exp_t line_q[$];
  int twr_seen = 0;
  int commits_seen = 0;

  // REQUESTS
  typedef struct {
    wt_req_hdr_t hdr;
    logic [63:0] data;
    int beats;
  } req_item_t;

  typedef struct {
    int id;
    logic [7:0] tag;
    logic [15:0] requester_id;
    wt_cpl_status_e status;
    logic [12:0] byte_count;
    logic [6:0] lower_addr;
    int dwords;
    bit check_data;
    logic [63:0] data;
  } exp_cpl_t;

  req_item_t req_q[$];
  exp_cpl_t exp_q[$];
  logic [63:0] results[int];
  int results_to_drop[$];
  int next_id = 1;
  logic [7:0] next_tag = 8'd0;
  int ur_seen = 0;
  int reads_done = 0;

  // CQ DRIVER AND CC MONITOR STATE
  bit driving = 1'b0;
  bit driver_flush = 1'b0;
  req_item_t drive_item;
  int drive_beat = 0;
  int idle_pct = 20;
  longint first_accept_cycle = -1;
  int cc_ready_pct = 100;
  bit cc_stalled = 1'b0;
  wt_cpl_beat_t cc_prev;
  int cq_blocked_cycles = 0;

  // LINE UNIT MODELS
  int busy_mode = 0;  // 0 idle, 1 random, 2 forced, 3 stories
  wt_busy_t busy_force = '0;
  wt_busy_t busy_random = '0;
  int busy_hold = 0;
  wt_busy_t busy_hist[4];

  // Stories in flight, each with the versions it latched at its start
  typedef struct {
    longint  start;
    longint  finish;
    wt_ver_t ver;
  } story_t;

  story_t stories[$];
  int story_pct = 20;
  int story_length = 60;
  wt_busy_t busy_story;
  bit count_on = 1'b0;
  int count_pct = 5;
  longint count_total[WT_COUNTERS];
  logic [WT_RULES-1:0] armed_model = '0;
  bit armed_churn = 1'b0;
  logic kill_model = 1'b0;
  int kill_set_pulses = 0;
  int kill_clear_pulses = 0;
  logic [WT_RULES-1:0] arm_seen = '0;

  // EVENT SOURCES
  bit event_on = 1'b0;
  int event_pct = 10;
  longint event_serial = 1;
  wt_event_t sent_q[EVENT_SOURCES][$];
  wt_event_t old_q[EVENT_SOURCES][$];  // sent before the last line reset
  int events_sent = 0;
  int events_received = 0;
  int events_skipped = 0;
  int events_in_host_reset = 0;
  longint first_event_after_reset = -1;
  bit first_stimulus = 1'b0;
  logic [63:0] in_reset_serial[$];
  longint next_number = 0;  // record number expected next from the event window
  int line_reset_records = 0;  // LINE_RESET records expected
  int line_reset_seen = 0;
  longint drop_base = 0;
  longint drop_input_base = 0;
  bit reader_on = 1'b0;
  bit reader_running = 1'b0;

  // LINE MONITOR STATE
  wt_ver_t mon_ver = '0;
  wt_settings_t mon_settings = '0;
  logic mon_enable = 1'b0;
  longint last_twr_cycle = -100;
  int line_reset_cycles = 0;

  // RANDOM TRAFFIC STATE
  bit random_commits = 1'b1;
  bit random_side_effects = 1'b1;

  // DMA CHANNEL MODELS
  logic [63:0] h2c_q[$];  // H2C0 beats still to be sent
  bit h2c_last_q[$];
  int h2c_valid_pct = 100;
  int h2c_beats_sent = 0;
  int c2h_event_ready_pct = 100;
  int c2h_event_records = 0;
  wt_event_t event_inject[$];  // records of a chosen kind from source 0
  longint err_pulses = 0;
  longint counted_received = 0;  // records of the kinds counted by MSI-X vector 8
  line_exp_t alt_q[$];  // H2C0 records, checked in their own order while both sources load

  // HEADLINE CAPTURE MODELS
  localparam int unsigned CAPTURE_WORDS_MAX = 36;
  wt_story_rec_t story_drv[2];
  wt_lane_beat_t beat_drv[2];
  wt_verdict_t verdict_drv[2];
  logic [63:0] cap_exp_words[2][$];  // expected records of each lane, word after word
  int cap_exp_beats[2][$];
  logic [63:0] cap_exp_id[2][$];
  int c2h_capture_ready_pct = 100;
  int cap_records = 0;
  int cap_beats = 0;
  int cap_skipped = 0;  // expected records missing from C2H1, dropped by the capture unit
  int cap_sent = 0;
  int cap_story_number = 0;
  int cap_gap = 0;  // extra line cycles after each story
  bit cap_cut_mode = 1'b0;  // a crossing reset may cut the record on C2H1
  int cap_cut_seen = 0;
  longint cap_story_id = 64'h5100_0000;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      story[l] = story_drv[l];
      lane_beat[l] = beat_drv[l];
      verdict[l] = verdict_drv[l];
    end
  end

  // A line register read waiting for its reply, used only to time a line reset against it
  logic line_read_in_flight;

  assign line_read_in_flight = u_dut.u_host.read_sent;

  // TEST LIBRARY
  // Static methods keep the simulator from inlining every call site.
  class Tb;

    static function automatic void fail(input string message);
      if (errors == 0) begin
        first_error = message;
      end
      errors++;
      $display("[%0t] error: %s", $time, message);
    endfunction

    static function automatic void check(input bit condition, input string message);
      if (condition) begin
        checks++;
      end else begin
        fail(message);
      end
    endfunction

    // MODEL
    static function automatic wt_settings_t shadow_settings();
      wt_settings_t value;
      value = '0;
      for (int i = 0; i < WT_FILTERS; i++) begin
        value.filter[i] = wt_filter_t'(m_filter[i][FILTER_W-1:0]);
      end
      value.story_cap = m_story_cap;
      value.second_cap = m_second_cap;
      value.order_id_base = m_order_id;
      return value;
    endfunction

    static function automatic void model_reset_host();
      m_order_id   = '0;
      m_story_cap  = '0;
      m_second_cap = '0;
      for (int i = 0; i < WT_FILTERS; i++) begin
        m_filter[i] = '0;
      end
      m_tw_table = '0;
      m_tw_addr = '0;
      m_tw_low = '0;
      m_commit_written = '0;
      m_control = '0;
      m_dma.delete();
      m_held = 1'b1;
      m_discarded = 0;
      m_bad_access = 1'b0;
      m_overrun = 1'b0;
      m_pending = 1'b0;
      m_line_resets = 0;
      arm_required = '0;
    endfunction

    static function automatic line_exp_t blank_entry();
      line_exp_t entry;
      entry.commit = 1'b0;
      entry.optional = 1'b0;
      entry.table_id = WT_TBL_MAP;
      entry.addr = '0;
      entry.data = '0;
      entry.ver = '0;
      entry.settings = '0;
      return entry;
    endfunction

    static function automatic void model_commit(input logic [4:0] bits);
      wt_commit_t commit;
      line_exp_t  entry;
      commit = wt_commit_t'(bits);
      if (m_held) begin
        m_discarded++;
        return;
      end
      if (m_pending) begin
        m_overrun = 1'b1;
        return;
      end
      m_line_ver = m_line_ver ^ commit.flip;
      if (commit.settings) begin
        m_line_settings = shadow_settings();
      end
      entry = blank_entry();
      entry.commit = 1'b1;
      entry.ver = m_line_ver;
      entry.settings = m_line_settings;
      line_q.push_back(entry);
      m_pending = 1'b1;
      m_applied++;
    endfunction

    static function automatic void model_table_write(input logic [63:0] data);
      line_exp_t entry;
      if (m_tw_table == 4'd15) begin
        model_commit(data[4:0]);
      end else if (m_held) begin
        m_discarded++;
      end else if (m_tw_table <= 4'd7) begin
        entry = blank_entry();
        entry.table_id = wt_table_e'(m_tw_table);
        entry.addr = m_tw_addr;
        entry.data = data;
        line_q.push_back(entry);
      end
      m_tw_addr = m_tw_addr + 16'd1;
    endfunction

    static function automatic logic [63:0] merge(input logic [63:0] old, input bit low,
                                                 input bit high, input logic [31:0] low_data,
                                                 input logic [31:0] high_data);
      return {high ? high_data : old[63:32], low ? low_data : old[31:0]};
    endfunction

    static function automatic void model_write(input logic [15:0] offset, input bit low,
                                               input bit high, input logic [31:0] low_data,
                                               input logic [31:0] high_data);
      logic [63:0] word;
      if (offset == WT_REG_ORDER_ID) begin
        m_order_id = merge(m_order_id, low, high, low_data, high_data);
      end else if (offset == WT_REG_CAPS && low) begin
        m_story_cap  = low_data[7:0];
        m_second_cap = low_data[31:16];
      end else if (offset >= WT_REG_FILTER && offset < WT_REG_FILTER + 16'h80) begin
        word = merge(m_filter[offset[6:3]], low, high, low_data, high_data);
        m_filter[offset[6:3]] = word & ((64'd1 << FILTER_W) - 64'd1);
      end else if (offset == WT_REG_TW_ADDR) begin
        word = merge({44'd0, m_tw_table, m_tw_addr}, low, high, low_data, high_data);
        {m_tw_table, m_tw_addr} = word[19:0];
      end else if (offset == WT_REG_TW_DATA) begin
        if (high) begin
          model_table_write({high_data, low ? low_data : m_tw_low});
        end else begin
          m_tw_low = low_data;
        end
      end else if (offset == WT_REG_CONTROL && low) begin
        m_control = low_data[1:0];
      end else if (offset >= WT_REG_DMA && offset < DMA_END) begin
        m_dma[int'(offset)] = merge(m_dma.exists(int'(offset)) ? m_dma[int'(offset)] : '0, low,
                                    high, low_data, high_data);
      end else if (offset == WT_REG_COMMIT && low) begin
        m_commit_written = low_data[4:0];
        model_commit(low_data[4:0]);
      end else if (offset == WT_REG_STATUS && low) begin
        if (low_data[ST_OVERRUN]) m_overrun = 1'b0;
        if (low_data[ST_BAD_ACCESS]) m_bad_access = 1'b0;
      end else if (offset == WT_REG_LOADER && low && low_data[1]) begin
        m_held = 1'b0;
        m_discarded = 0;
      end else if (offset >= WT_REG_ARM && offset < WT_REG_ARM + 16'h20) begin
        word = {high ? high_data : 32'd0, low ? low_data : 32'd0};
        arm_allowed[offset[4:3]*64+:64] = arm_allowed[offset[4:3]*64+:64] | word;
        arm_required[offset[4:3]*64+:64] = arm_required[offset[4:3]*64+:64] | word;
      end
    endfunction

    // Value of a register word when the model knows it exactly
    static function automatic bit model_read(input logic [15:0] offset, output logic [63:0] value);
      value = '0;
      if (offset == WT_REG_ID) begin
        value = WT_ID_VALUE;
      end else if (offset == WT_REG_ORDER_ID) begin
        value = m_order_id;
      end else if (offset == WT_REG_CAPS) begin
        value = {32'd0, m_second_cap, 8'd0, m_story_cap};
      end else if (offset >= WT_REG_FILTER && offset < WT_REG_FILTER + 16'h80) begin
        value = m_filter[offset[6:3]];
      end else if (offset == WT_REG_TW_ADDR) begin
        value = {44'd0, m_tw_table, m_tw_addr};
      end else if (offset == WT_REG_COMMIT) begin
        value = 64'(m_commit_written);
      end else if (offset == WT_REG_CONTROL) begin
        value = 64'(m_control);
      end else if (offset >= WT_REG_DMA && offset < DMA_END) begin
        value = m_dma.exists(int'(offset)) ? m_dma[int'(offset)] : '0;
      end else if (offset == WT_REG_LOADER) begin
        value = {32'(m_discarded), 31'd0, m_held};
        return m_held_known;
      end else if (offset == WT_REG_COUNTER + 16'd240) begin
        value = 64'(m_line_resets);
        return m_line_resets_known;
      end else if (offset == WT_REG_STATUS || offset == WT_REG_COMMIT_COUNT ||
                   offset == WT_REG_ACTIVE || offset == WT_REG_KILL ||
                   offset == REG_EVENT_STATUS) begin
        return 1'b0;
      end else if (offset >= WT_REG_ARM && offset < WT_REG_ARM + 16'h20) begin
        return 1'b0;
      end else if (offset >= WT_REG_COUNTER && offset < WT_REG_COUNTER + 16'(LINE_COUNTERS * 8)) begin
        return 1'b0;
      end else if (offset >= REG_EVENT_DATA && offset <= REG_EVENT_LAST) begin
        return 1'b0;
      end
      return 1'b1;
    endfunction

    static function automatic wt_req_hdr_t make_hdr(
        input wt_tlp_kind_e kind, input logic [15:0] offset, input int dwords,
        input logic [3:0] first_be, input logic [3:0] last_be);
      wt_req_hdr_t hdr;
      hdr = '0;
      hdr.kind = kind;
      hdr.addr = BAR_BASE | 64'(offset[BAR0_ADDR_W-1:0]);
      hdr.dwords = 11'(dwords);
      hdr.first_be = first_be;
      hdr.last_be = last_be;
      hdr.requester_id = 16'h0100 + 16'($urandom_range(255, 0));
      hdr.tag = next_tag;
      next_tag = next_tag + 8'd1;
      return hdr;
    endfunction

    // Queues one request, applies it to the model and returns the read's result id
    static function automatic int issue(input wt_req_hdr_t hdr, input logic [63:0] data,
                                        input int beats, input bit check_data);
      int id;
      bit is_read;
      bit is_write;
      bit one;
      bit two;
      bit good;
      logic [15:0] offset;
      logic [63:0] word;
      exp_cpl_t entry;
      req_item_t item;
      id = next_id++;
      is_read = hdr.kind == WT_TLP_MRD;
      is_write = hdr.kind == WT_TLP_MWR;
      one = hdr.dwords == 11'd1 && hdr.first_be == 4'hf && hdr.last_be == 4'h0 &&
          hdr.addr[1:0] == 2'd0;
      two = hdr.dwords == 11'd2 && hdr.first_be == 4'hf && hdr.last_be == 4'hf &&
          hdr.addr[2:0] == 3'd0;
      good = hdr.bar == 3'd0 && !hdr.poisoned && (one || two);
      offset = 16'({hdr.addr[BAR0_ADDR_W-1:3], 3'd0});
      item.hdr = hdr;
      item.data = data;
      item.beats = beats;
      req_q.push_back(item);
      if (is_read) begin
        entry.id = id;
        entry.tag = hdr.tag;
        entry.requester_id = hdr.requester_id;
        entry.lower_addr = hdr.addr[6:0];
        entry.data = '0;
        if (good) begin
          entry.status = WT_CPL_SC;
          entry.dwords = two ? 2 : 1;
          entry.byte_count = two ? 13'd8 : 13'd4;
          entry.check_data = model_read(offset, word) && check_data;
          entry.data = two ? word : (hdr.addr[2] ? {32'd0, word[63:32]} : {32'd0, word[31:0]});
        end else begin
          entry.status = WT_CPL_UR;
          entry.dwords = 0;
          entry.byte_count = 13'(int'(hdr.dwords) * 4);
          entry.check_data = 1'b0;
        end
        exp_q.push_back(entry);
      end else if (is_write && good) begin
        model_write(offset, two || !hdr.addr[2], two || hdr.addr[2], data[31:0],
                    two ? data[63:32] : data[31:0]);
      end else if (is_write) begin
        m_bad_access = 1'b1;
      end
      return id;
    endfunction

    static function automatic void write_nb(input logic [15:0] offset, input int size,
                                            input logic [63:0] data);
      int id;
      id = issue(make_hdr(WT_TLP_MWR, offset, size / 4, 4'hf, (size == 8) ? 4'hf : 4'h0), data, 1,
                 1'b1);
    endfunction

    static function automatic int read_nb(input logic [15:0] offset, input int size,
                                          input bit check_data);
      return issue(make_hdr(WT_TLP_MRD, offset, size / 4, 4'hf, (size == 8) ? 4'hf : 4'h0), '0, 1,
                   check_data);
    endfunction

    static task automatic wait_result(input int id, output logic [63:0] data);
      int waited;
      waited = 0;
      while (!results.exists(
          id
      )) begin
        @(posedge clk_host);
        waited++;
        if (waited > 20000) begin
          fail($sformatf("read %0d never completed", id));
          data = '0;
          return;
        end
      end
      data = results[id];
      results.delete(id);
    endtask

    static task automatic bar_read(input logic [15:0] offset, input int size,
                                   output logic [63:0] data);
      int id;
      id = read_nb(offset, size, 1'b1);
      wait_result(id, data);
    endtask

    static task automatic bar_write(input logic [15:0] offset, input int size,
                                    input logic [63:0] data);
      write_nb(offset, size, data);
    endtask

    static task automatic expect_read(input logic [15:0] offset, input logic [63:0] value,
                                      input string what);
      logic [63:0] data;
      bar_read(offset, 8, data);
      check(data == value, $sformatf("%s: read 0x%0h, expected 0x%0h", what, data, value));
    endtask

    static task automatic host_idle();
      int waited;
      waited = 0;
      while (req_q.size() != 0 || driving || exp_q.size() != 0) begin
        @(posedge clk_host);
        waited++;
        if (waited > 50000) begin
          fail("host requests did not drain");
          return;
        end
      end
    endtask

    static function automatic wt_req_beat_t make_beat(input req_item_t item, input int index);
      wt_req_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sop = index == 0;
      beat.eop = index == item.beats - 1;
      beat.dw_keep = 8'hff;
      beat.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (index == 0) begin
        beat.data[63:0] = item.data;
        beat.hdr = item.hdr;
        if (item.hdr.dwords < 11'd8) begin
          beat.dw_keep = 8'((1 << item.hdr.dwords) - 1);
        end
      end
      return beat;
    endfunction

    // LINE SIDE
    static function automatic wt_event_t make_event(input int source);
      wt_event_t record;
      record = '0;
      record.kind = wt_event_e'($urandom_range(13, 0));
      record.lane = 1'($urandom);
      record.feed = 2'($urandom);
      record.story = 8'(source);
      record.rule = 8'($urandom);
      record.tmpl = 8'($urandom);
      record.delay = 16'($urandom);
      record.cycle = 16'(line_cycle);
      record.seq = 64'(event_serial);
      record.story_id = {$urandom, $urandom};
      record.tod_frame = {$urandom, $urandom};
      record.tod_trigger = {$urandom, $urandom};
      record.tod_fire = {$urandom, $urandom};
      event_serial++;
      return record;
    endfunction

    static function automatic bit shadow_busy(input wt_table_e table_id, input wt_busy_t value,
                                              input wt_ver_t current);
      case (table_id)
        WT_TBL_MAP: return value.map[!current.map];
        WT_TBL_ROOT, WT_TBL_D2, WT_TBL_BUCKET, WT_TBL_OUTPUT: return value.image[!current.image];
        WT_TBL_RULE: return value.rules[!current.rules];
        default: return value.tmpl[!current.tmpl];
      endcase
    endfunction

    static function automatic bit version_of(input wt_table_e table_id, input wt_ver_t value);
      case (table_id)
        WT_TBL_MAP: return value.map;
        WT_TBL_ROOT, WT_TBL_D2, WT_TBL_BUCKET, WT_TBL_OUTPUT: return value.image;
        WT_TBL_RULE: return value.rules;
        default: return value.tmpl;
      endcase
    endfunction

    // Commits whose effect cannot be seen at the ports are retired once counted as applied
    static function automatic bit invisible_commit();
      return line_q.size() != 0 && line_q[0].commit && line_q[0].ver == mon_ver &&
          line_q[0].settings == mon_settings && mon_enable;
    endfunction

    // Reads COMMIT_COUNT until it reaches the model's count, and checks the pending flag clears
    static task automatic wait_commits(input string what);
      logic [63:0] data;
      int tries;
      tries = 0;
      do begin
        repeat (10) @(posedge clk_host);
        bar_read(WT_REG_COMMIT_COUNT, 8, data);
        tries++;
      end while (data != 64'(m_applied) && tries < 400);
      check(data == 64'(m_applied), $sformatf(
            "%s: COMMIT_COUNT %0d, expected %0d", what, data, m_applied));
      repeat (10) @(posedge clk_host);
      bar_read(WT_REG_STATUS, 8, data);
      check(!data[ST_PENDING] && (m_applied == 0 || data[ST_RULES_ENABLED]), $sformatf(
            "%s: STATUS 0x%0h after the commits applied", what, data));
      m_pending = 1'b0;
      while (invisible_commit()) begin
        void'(line_q.pop_front());
      end
    endtask

    static function automatic bit writes_expected(input bit with_optional);
      foreach (line_q[i]) begin
        if (!line_q[i].commit && (with_optional || !line_q[i].optional)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Waits for the expected table writes, then for the commits behind them
    static task automatic line_idle(input bit with_optional);
      int waited;
      waited = 0;
      while (writes_expected(
          with_optional
      )) begin
        @(posedge clk_host);
        waited++;
        if (waited > 20000) begin
          fail($sformatf("loader did not drain, %0d records expected", line_q.size()));
          line_q.delete();
          return;
        end
      end
      if (!with_optional) begin
        for (int i = line_q.size() - 1; i >= 0; i--) begin
          if (line_q[i].optional) line_q.delete(i);
        end
      end
      if (line_q.size() != 0) begin
        wait_commits("loader drain");
      end
      check(line_q.size() == 0, $sformatf("%0d records never presented", line_q.size()));
    endtask

    // A commit in random traffic waits until it is applied, because a second one would be ignored
    static task automatic commit_and_wait(input logic [4:0] bits);
      bar_write(WT_REG_COMMIT, 8, 64'(bits));
      host_idle();
      wait_commits("commit in traffic");
    endtask

    // Checks one event record in the host layout against what the sources sent
    static function automatic void check_event_record(input logic [63:0] words[7]);
      wt_event_t record;
      int source;
      bit found;
      bit old;
      record = {words[0], words[1], words[2], words[3], words[4], words[5]};
      check(words[6] == 64'(next_number), $sformatf(
            "event record number %0d, expected %0d", words[6], next_number));
      next_number = longint'(words[6]) + 1;
      if (record.kind inside {WT_EV_GAP, WT_EV_REVERT, WT_EV_TRUNC, WT_EV_QUEUE_FULL, WT_EV_LATE_HIT,
                              WT_EV_NO_CONTEXT, WT_EV_LINE_RESET}) begin
        counted_received++;
      end
      if (record.kind == WT_EV_LINE_RESET) begin
        wt_event_t blank;
        blank = '0;
        blank.kind = WT_EV_LINE_RESET;
        check(record == blank, "LINE_RESET record with fields set");
        check(line_reset_seen < line_reset_records, "LINE_RESET record without a line reset");
        line_reset_seen++;
        return;
      end
      source = int'(record.story);
      if (source >= EVENT_SOURCES) begin
        fail($sformatf("event from unknown source %0d", source));
        return;
      end
      found = 1'b0;
      old   = 1'b0;
      while (old_q[source].size() != 0 && !found) begin
        if (old_q[source][0] == record) begin
          found = 1'b1;
          old   = 1'b1;
        end
        void'(old_q[source].pop_front());
      end
      while (sent_q[source].size() != 0 && !found) begin
        if (sent_q[source][0] == record) begin
          found = 1'b1;
        end else if (sent_q[source][0].seq < record.seq) begin
          events_skipped++;
        end else begin
          break;
        end
        void'(sent_q[source].pop_front());
      end
      check(found, $sformatf(
            "event serial %0d from source %0d not sent or out of order", record.seq, source));
      foreach (in_reset_serial[i]) begin
        if (in_reset_serial[i] == record.seq) begin
          fail($sformatf("event %0d produced during host reset was delivered", record.seq));
        end
      end
      if (64'(first_event_after_reset) == record.seq) begin
        first_event_after_reset = -2;
      end
      if (!old) begin
        events_received++;
      end
    endfunction

    // EVENT READER
    static task automatic read_event(output bit got);
      logic [63:0] level;
      logic [63:0] word;
      logic [63:0] words[7];
      int ids[7];
      bar_read(REG_EVENT_STATUS, 8, level);
      got = level != 0;
      if (!got) begin
        return;
      end
      if ($urandom_range(3, 0) == 0) begin
        // dword reads: the upper half of the last word pops, so it is read after a check
        for (int k = 0; k < 7; k++) begin
          ids[0] = read_nb(REG_EVENT_DATA + 16'(k * 8), 4, 1'b0);
          wait_result(ids[0], word);
          words[k][31:0] = word[31:0];
          if (k == 6) begin
            bar_read(REG_EVENT_DATA + 16'd8, 8, level);
            check(level == words[1], "the lower half of the last event word popped the record");
          end
          ids[0] = read_nb(REG_EVENT_DATA + 16'(k * 8 + 4), 4, 1'b0);
          wait_result(ids[0], word);
          words[k][63:32] = word[31:0];
        end
      end else begin
        for (int k = 0; k < 7; k++) begin
          ids[k] = read_nb(REG_EVENT_DATA + 16'(k * 8), 8, 1'b0);
        end
        for (int k = 0; k < 7; k++) begin
          wait_result(ids[k], words[k]);
        end
      end
      bar_read(REG_EVENT_DATA + 16'd8, 8, level);
      check(level != words[1] || words[1] == '0, "reading the last event word did not pop");
      check_event_record(words);
    endtask

    static task automatic drain_events();
      bit got;
      int idle;
      idle = 0;
      while (idle < 3) begin
        read_event(got);
        if (got) begin
          idle = 0;
        end else begin
          idle++;
          repeat (30) @(posedge clk_host);
        end
      end
    endtask

    static task automatic event_reader();
      bit got;
      reader_running = 1'b1;
      while (reader_on) begin
        read_event(got);
        if (!got) begin
          repeat (10) @(posedge clk_host);
        end
      end
      reader_running = 1'b0;
    endtask

    static task automatic stop_reader();
      reader_on = 1'b0;
      while (reader_running) begin
        @(posedge clk_host);
      end
    endtask

    // COUNTER AND EVENT CHECKS
    static task automatic start_event_epoch();
      logic [63:0] data;
      repeat (50) @(posedge clk_host);
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_EVENTS_DROPPED) * 8), 8, data);
      drop_base = longint'(data);
      drop_input_base = count_total[WT_CNT_EVENTS_DROPPED];
      events_sent = 0;
      events_received = 0;
      events_skipped = 0;
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        sent_q[s].delete();
      end
    endtask

    // Stops the line traffic, drains and compares every counter and the event accounting
    static task automatic check_counters(input string what, input bit exact_events,
                                         input int lost_max, input int min_drops,
                                         output longint drops);
      logic [63:0] data;
      longint left;
      event_on = 1'b0;
      count_on = 1'b0;
      repeat (20) @(posedge clk_host);
      drain_events();
      repeat (50) @(posedge clk_host);
      drops = 0;
      for (int c = 0; c < 64; c++) begin
        bar_read(WT_REG_COUNTER + 16'(c * 8), 8, data);
        if (c == int'(WT_CNT_EVENTS_DROPPED)) begin
          drops = longint'(data) - drop_base - (count_total[c] - drop_input_base);
        end else if (c < LINE_COUNTERS) begin
          check(longint'(data) == count_total[c], $sformatf(
                "%s: counter %0d is %0d, expected %0d", what, c, data, count_total[c]));
        end else if (c == int'(WT_CNT_TRESET)) begin
          check(data == 64'(m_line_resets), $sformatf(
                "%s: TRESET %0d, expected %0d", what, data, m_line_resets));
        end else begin
          check(data == '0, $sformatf("%s: counter %0d beyond the list reads %0d", what, c, data));
        end
      end
      left = 0;
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        left += sent_q[s].size();
      end
      if (exact_events) begin
        check(longint'(events_received) + drops == longint'(events_sent), $sformatf(
              "%s: events sent %0d, received %0d, counted as dropped %0d",
              what,
              events_sent,
              events_received,
              drops
              ));
        check(longint'(events_skipped) + left == drops, $sformatf(
              "%s: %0d events missing from the stream, %0d counted as dropped",
              what,
              longint'(events_skipped) + left,
              drops
              ));
      end else begin
        check(
            longint'(events_received) + drops <= longint'(events_sent) &&
              longint'(events_received) + drops + longint'(lost_max) >= longint'(events_sent),
            $sformatf(
            "%s: events sent %0d, received %0d, dropped %0d, lost at most %0d",
            what,
            events_sent,
            events_received,
            drops,
            lost_max
            ));
      end
      check(drops >= longint'(min_drops), $sformatf(
            "%s: %0d events counted as dropped, at least %0d", what, drops, min_drops));
      check(
          line_reset_seen == line_reset_records, $sformatf(
          "%s: %0d LINE_RESET records read, %0d expected", what, line_reset_seen, line_reset_records
          ));
      $display("[%0t] %s: events sent %0d received %0d dropped %0d", $time, what, events_sent,
               events_received, drops);
    endtask

    // RESETS
    static task automatic host_reset(input int cycles);
      @(negedge clk_host);
      rst_host_n   = 1'b0;
      driver_flush = 1'b1;
      req_q.delete();
      exp_q.delete();
      results.delete();
      model_reset_host();
      foreach (line_q[i]) begin
        line_q[i].optional = 1'b1;
      end
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        foreach (sent_q[s][i]) old_q[s].push_back(sent_q[s][i]);
        sent_q[s].delete();
      end
      next_number = 0;
      line_reset_records = 0;
      line_reset_seen = 0;
      repeat (cycles) @(negedge clk_host);
    endtask

    static task automatic host_release();
      first_accept_cycle = -1;
      rst_host_n = 1'b1;
    endtask

    // Events sent before the reset may still wait in the host FIFO; the rest start a new epoch.
    static task automatic line_reset_start();
      @(negedge clk);
      rst_n = 1'b0;
      line_q.delete();
      m_held = 1'b1;
      m_discarded = 0;
      m_pending = 1'b0;
      m_applied = 0;
      m_line_ver = '0;
      m_line_settings = '0;
      arm_allowed = '0;
      arm_required = '0;
      arm_seen = '0;
      for (int c = 0; c < WT_COUNTERS; c++) begin
        count_total[c] = 0;
      end
      events_sent = 0;
      events_received = 0;
      events_skipped = 0;
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        foreach (sent_q[s][i]) old_q[s].push_back(sent_q[s][i]);
        sent_q[s].delete();
      end
      drop_base = 0;
      drop_input_base = 0;
      m_line_resets_known = 1'b0;
      line_reset_records++;
    endtask

    // RANDOM TRAFFIC
    static function automatic logic [15:0] random_offset();
      case ($urandom_range(
          21, 0
      ))
        0: return WT_REG_ID;
        1: return WT_REG_CONTROL;
        2: return WT_REG_ORDER_ID;
        3: return WT_REG_CAPS;
        4, 5: return WT_REG_FILTER + 16'($urandom_range(15, 0) * 8);
        6: return WT_REG_TW_ADDR;
        7: return WT_REG_COMMIT;
        8: return 16'($urandom_range(16'h3ff, 16'h2f8) & 16'hfff8);
        9: return 16'h1000 + 16'($urandom_range(16'h1ff, 0) * 8);
        10: return 16'h2000 + 16'($urandom_range(16'h1ff, 0) * 8);
        11: return WT_REG_TW_DATA;
        12: return WT_REG_LOADER;
        13: return 16'h0050 + 16'($urandom_range(5, 0) * 8);
        14: return WT_REG_STATUS;
        15: return WT_REG_COMMIT_COUNT;
        16: return WT_REG_ACTIVE;
        17: return WT_REG_KILL;
        18: return WT_REG_ARM + 16'($urandom_range(3, 0) * 8);
        19: return WT_REG_COUNTER + 16'($urandom_range(29, 0) * 8);
        20: return WT_REG_COUNTER + 16'(int'(WT_CNT_TRESET) * 8);
        default: return REG_EVENT_STATUS;
      endcase
    endfunction

    static function automatic void random_read();
      logic [15:0] offset;
      int id;
      offset = random_offset();
      if ($urandom_range(1, 0) == 1) begin
        id = read_nb(offset, 8, 1'b1);
      end else begin
        id = read_nb(offset + 16'($urandom_range(1, 0) * 4), 4, 1'b1);
      end
      results_to_drop.push_back(id);
    endfunction

    static function automatic void random_write();
      logic [15:0] offset;
      logic [63:0] data;
      int size;
      data = {$urandom, $urandom};
      size = ($urandom_range(1, 0) == 1) ? 8 : 4;
      case ($urandom_range(
          19, 0
      ))
        0, 1: begin
          offset  = WT_REG_CONTROL;
          data[0] = 1'b0;
        end
        2, 3: offset = WT_REG_ORDER_ID;
        4, 5: offset = WT_REG_CAPS;
        6, 7, 8: offset = WT_REG_FILTER + 16'($urandom_range(15, 0) * 8);
        9: begin
          offset = WT_REG_TW_ADDR;
          data[19:16] = 4'($urandom_range(9, 0));
        end
        10, 11, 12, 13: offset = WT_REG_TW_DATA;
        14: begin
          offset = WT_REG_STATUS;
          data[63:5] = '0;
        end
        15: offset = random_side_effects ? WT_REG_ARM + 16'($urandom_range(3, 0) * 8) : WT_REG_ID;
        16: begin
          offset = random_side_effects ? WT_REG_KILL : WT_REG_ID;
          data[63:2] = '0;
        end
        17: offset = WT_REG_ID;
        18: offset = WT_REG_COUNTER + 16'($urandom_range(63, 0) * 8);
        default: offset = 16'h1000 + 16'($urandom_range(16'h3ff, 0) * 8);
      endcase
      if (size == 4 && $urandom_range(1, 0) == 1) begin
        offset = offset + 16'd4;
      end
      write_nb(offset, size, data);
    endfunction

    static function automatic void random_bad();
      wt_req_hdr_t hdr;
      int beats;
      int id;
      hdr = make_hdr(($urandom_range(1, 0) == 1) ? WT_TLP_MRD : WT_TLP_MWR, random_offset(), 2,
                     4'hf, 4'hf);
      beats = 1;
      case ($urandom_range(
          9, 0
      ))
        0: hdr.dwords = 11'($urandom_range(64, 3));
        1: hdr.first_be = 4'($urandom_range(14, 0));
        2: hdr.last_be = 4'($urandom_range(14, 0));
        3: hdr.addr[2] = 1'b1;
        4: hdr.addr[1:0] = 2'($urandom_range(3, 1));
        5: hdr.bar = 3'($urandom_range(5, 1));
        6: begin
          hdr.dwords   = 11'd1;
          hdr.first_be = 4'($urandom_range(14, 0));
          hdr.last_be  = 4'h0;
        end
        7: begin
          hdr.dwords  = 11'd1;
          hdr.last_be = 4'($urandom_range(15, 1));
        end
        8: hdr.poisoned = 1'b1;
        default: hdr.kind = ($urandom_range(1, 0) == 1) ? WT_TLP_MSG : WT_TLP_CPLD;
      endcase
      if (hdr.kind != WT_TLP_MRD && hdr.dwords > 11'd8) begin
        beats = (int'(hdr.dwords) + 7) / 8;
      end
      id = issue(hdr, {$urandom, $urandom}, beats, 1'b1);
      if (hdr.kind == WT_TLP_MRD) begin
        results_to_drop.push_back(id);
      end
    endfunction

    static task automatic random_traffic(input int operations);
      for (int n = 0; n < operations; n++) begin
        case ($urandom_range(
            49, 0
        ))
          0: begin
            if (random_commits) begin
              commit_and_wait(5'($urandom));
            end
          end
          1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20: random_read();
          21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40:
          random_write();
          default: random_bad();
        endcase
        if ($urandom_range(3, 0) == 0) begin
          @(posedge clk_host);
        end
        while (req_q.size() > 16) begin
          @(posedge clk_host);
        end
        while (results_to_drop.size() != 0 && results.exists(
            results_to_drop[0]
        )) begin
          results.delete(results_to_drop.pop_front());
        end
      end
    endtask

    static task automatic random_done();
      host_idle();
      while (results_to_drop.size() != 0) begin
        results.delete(results_to_drop.pop_front());
      end
    endtask

    static task automatic program_shadows();
      bar_write(WT_REG_ORDER_ID, 8, {$urandom, $urandom});
      bar_write(WT_REG_CAPS, 8, {$urandom, $urandom});
      for (int i = 0; i < WT_FILTERS; i++) begin
        bar_write(WT_REG_FILTER + 16'(i * 8), 8, {$urandom, $urandom});
      end
    endtask

    // TESTS
    static task automatic test_power_on();
      logic [63:0] data;
      $display("[%0t] power-on state and loader discard", $time);
      expect_read(WT_REG_ID, WT_ID_VALUE, "ID");
      expect_read(WT_REG_CONTROL, 64'd0, "CONTROL after power-on");
      expect_read(WT_REG_LOADER, 64'd1, "LOADER discards after power-on");
      bar_read(WT_REG_STATUS, 8, data);
      check(data == 64'd1, $sformatf("STATUS after power-on 0x%0h", data));
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_MAP), 16'h0010});
      bar_write(WT_REG_TW_DATA, 8, 64'h1111_2222_3333_4444);
      bar_write(WT_REG_TW_DATA, 4, 64'h5555_6666);
      bar_write(WT_REG_TW_DATA + 16'd4, 4, 64'h7777_8888);
      bar_write(WT_REG_COMMIT, 4, 64'h1f);
      host_idle();
      repeat (100) @(posedge clk_host);
      check(twr_seen == 0 && ver == '0 && !rule_enable, "records passed a discarding loader");
      expect_read(WT_REG_COMMIT_COUNT, 64'd0, "COMMIT_COUNT while discarding");
      expect_read(WT_REG_LOADER, {32'd3, 32'd1}, "LOADER counts discarded records");
      expect_read(WT_REG_COMMIT, 64'h1f, "COMMIT reads the last value written");
      expect_read(WT_REG_TW_ADDR, {44'd0, 4'(WT_TBL_MAP), 16'h0012}, "TW_ADDR after discards");
      bar_write(WT_REG_LOADER, 4, 64'd1);
      expect_read(WT_REG_LOADER, {32'd3, 32'd1}, "LOADER bit 0 is read only");
      bar_write(WT_REG_LOADER, 4, LOADER_RESUME);
      expect_read(WT_REG_LOADER, 64'd0, "LOADER after RESUME");
      kill_pin = 1'b1;
      repeat (10) @(posedge clk_host);
      bar_read(WT_REG_KILL, 8, data);
      check(data == 64'd4, $sformatf("KILL with the pin high 0x%0h", data));
      kill_pin = 1'b0;
      repeat (10) @(posedge clk_host);
      expect_read(WT_REG_KILL, 64'd0, "KILL with the pin low");
    endtask

    static task automatic test_registers();
      logic [63:0] data;
      int id;
      $display("[%0t] register kinds and access sizes", $time);
      bar_write(WT_REG_ORDER_ID, 8, 64'h0123_4567_89ab_cdef);
      expect_read(WT_REG_ORDER_ID, 64'h0123_4567_89ab_cdef, "ORDER_ID 8-byte");
      bar_write(WT_REG_ORDER_ID + 16'd4, 4, 64'h0000_0000_dead_beef);
      expect_read(WT_REG_ORDER_ID, 64'hdead_beef_89ab_cdef, "ORDER_ID upper dword");
      bar_write(WT_REG_ORDER_ID, 4, 64'h0000_0000_0bad_f00d);
      bar_read(WT_REG_ORDER_ID, 4, data);
      check(data == 64'h0bad_f00d, "ORDER_ID lower dword read");
      bar_read(WT_REG_ORDER_ID + 16'd4, 4, data);
      check(data == 64'hdead_beef, "ORDER_ID upper dword read");
      bar_write(WT_REG_CAPS, 8, 64'hffff_ffff_ffff_ffff);
      expect_read(WT_REG_CAPS, 64'h0000_0000_ffff_00ff, "CAPS fields");
      bar_write(WT_REG_CAPS + 16'd4, 4, 64'h0);
      expect_read(WT_REG_CAPS, 64'h0000_0000_ffff_00ff, "CAPS upper dword has no bits");
      bar_write(WT_REG_CONTROL, 8, 64'hffff_ffff_ffff_ffff);
      expect_read(WT_REG_CONTROL, 64'd3, "CONTROL fields");
      bar_write(WT_REG_CONTROL + 16'd4, 4, 64'h0);
      expect_read(WT_REG_CONTROL, 64'd3, "CONTROL upper dword has no bits");
      bar_write(WT_REG_CONTROL, 4, 64'h0);
      expect_read(WT_REG_CONTROL, 64'd0, "CONTROL cleared");
      for (int i = 0; i < WT_FILTERS; i++) begin
        bar_write(WT_REG_FILTER + 16'(i * 8), 8, {$urandom, $urandom});
      end
      for (int i = 0; i < WT_FILTERS; i++) begin
        id = read_nb(WT_REG_FILTER + 16'(i * 8), 8, 1'b1);
        results_to_drop.push_back(id);
      end
      bar_write(WT_REG_TW_ADDR, 8, 64'hffff_ffff_fff3_1234);
      expect_read(WT_REG_TW_ADDR, 64'h0000_0000_0003_1234, "TW_ADDR fields");
      expect_read(WT_REG_TW_DATA, 64'd0, "TW_DATA reads zero");
      expect_read(16'h1000, 64'd0, "DMA space before any write");
      expect_read(16'h1240, 64'd0, "DMA global space before any write");
      expect_read(16'h2000, 64'd0, "MSI-X table before any write");
      expect_read(16'h2800, 64'd0, "MSI-X PBA before any write");
      expect_read(16'h3ff8, 64'd0, "top of BAR0 reads zero");
      expect_read(WT_REG_COUNTER + 16'h1f8, 64'd0, "last counter slot reads zero");
      expect_read(16'h0058, 64'd0, "gap reads zero");
      bar_read(WT_REG_ID + 16'd4, 4, data);
      check(data == {32'd0, WT_ID_VALUE[63:32]}, "ID upper dword");
      random_done();
    endtask

    static task automatic test_bad_requests();
      wt_req_hdr_t hdr;
      int id;
      logic [63:0] data;
      int ur_before;
      $display("[%0t] unsupported requests", $time);
      ur_before = ur_seen;
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 3, 4'hf, 4'hf);
      id = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 1, 4'h3, 4'h0);
      id  = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID + 16'd4, 2, 4'hf, 4'hf);
      id  = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 2, 4'hf, 4'h7);
      id  = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 1, 4'hf, 4'h0);
      hdr.addr[1:0] = 2'd2;
      id = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 1, 4'hf, 4'h0);
      hdr.bar = 3'd1;
      id = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_COUNTER, 16, 4'he, 4'h3);
      id  = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 1, 4'hf, 4'h8);
      id  = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      hdr = make_hdr(WT_TLP_MRD, WT_REG_ID, 2, 4'hf, 4'hf);
      hdr.poisoned = 1'b1;
      id = issue(hdr, '0, 1, 1'b1);
      wait_result(id, data);
      check(ur_seen - ur_before == 9, $sformatf(
            "%0d UR completions for 9 unsupported reads", ur_seen - ur_before));

      // other kinds are discarded without a flag
      bar_write(WT_REG_ORDER_ID, 8, 64'h5555_6666_7777_8888);
      hdr = make_hdr(WT_TLP_MSG, WT_REG_ORDER_ID, 1, 4'hf, 4'h0);
      id  = issue(hdr, 64'h6, 1, 1'b1);
      hdr = make_hdr(WT_TLP_CPLD, WT_REG_ORDER_ID, 2, 4'hf, 4'hf);
      id  = issue(hdr, 64'h6, 1, 1'b1);
      bar_read(WT_REG_STATUS, 8, data);
      check(!data[ST_BAD_ACCESS], "a message or completion set BAD_ACCESS");

      // unsupported writes leave the registers alone and set BAD_ACCESS
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID, 4, 4'hf, 4'hf);
      id  = issue(hdr, 64'h1, 1, 1'b1);
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_BAD_ACCESS], "BAD_ACCESS not set by an unsupported write");
      bar_write(WT_REG_STATUS + 16'd4, 4, 64'h10);
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_BAD_ACCESS], "BAD_ACCESS cleared by a write to the upper dword");
      bar_write(WT_REG_STATUS, 8, 64'h0f);
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_BAD_ACCESS], "BAD_ACCESS cleared by a write of 0");
      bar_write(WT_REG_STATUS, 8, 64'h10);
      bar_read(WT_REG_STATUS, 8, data);
      check(!data[ST_BAD_ACCESS], "BAD_ACCESS not cleared by a write of 1");
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID, 24, 4'hf, 4'hf);
      id = issue(hdr, 64'h2, 3, 1'b1);
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID, 2, 4'hf, 4'hf);
      hdr.poisoned = 1'b1;
      id = issue(hdr, 64'h3, 1, 1'b1);
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID, 2, 4'hf, 4'hf);
      hdr.bar = 3'd2;
      id = issue(hdr, 64'h4, 1, 1'b1);
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID, 1, 4'h1, 4'h0);
      id = issue(hdr, 64'h5, 1, 1'b1);
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID + 16'd4, 2, 4'hf, 4'hf);
      id = issue(hdr, 64'h7, 1, 1'b1);
      hdr = make_hdr(WT_TLP_MWR, WT_REG_ORDER_ID, 1, 4'hf, 4'h4);
      id = issue(hdr, 64'h8, 1, 1'b1);
      expect_read(WT_REG_ORDER_ID, 64'h5555_6666_7777_8888, "ORDER_ID after unsupported writes");
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_BAD_ACCESS], "BAD_ACCESS after unsupported writes");
      bar_write(WT_REG_STATUS, 4, 64'h10);
    endtask

    static task automatic test_kill_and_arm();
      logic [63:0] data;
      int sets;
      int clears;
      $display("[%0t] kill and arm commands", $time);
      sets   = kill_set_pulses;
      clears = kill_clear_pulses;
      bar_write(WT_REG_KILL, 4, 64'd1);
      repeat (40) @(posedge clk_host);
      expect_read(WT_REG_KILL, 64'd1, "KILL after a set");
      bar_write(WT_REG_KILL, 8, 64'd2);
      repeat (40) @(posedge clk_host);
      expect_read(WT_REG_KILL, 64'd0, "KILL after a clear");
      bar_write(WT_REG_KILL, 8, 64'd3);
      repeat (40) @(posedge clk_host);
      expect_read(WT_REG_KILL, 64'd1, "KILL after a set with a clear");
      bar_write(WT_REG_KILL, 8, 64'd2);
      repeat (40) @(posedge clk_host);
      check(kill_set_pulses - sets == 2 && kill_clear_pulses - clears == 2, $sformatf(
            "kill pulses %0d set, %0d clear", kill_set_pulses - sets, kill_clear_pulses - clears));

      bar_write(WT_REG_ARM, 8, 64'h8000_0000_0000_0001);
      bar_write(WT_REG_ARM + 16'd8, 4, 64'h0000_0000_0000_0100);
      bar_write(WT_REG_ARM + 16'd20, 4, 64'h0000_0000_4000_0000);
      bar_write(WT_REG_ARM + 16'd24, 8, 64'h0000_0001_0000_0000);
      host_idle();
      repeat (40) @(posedge clk_host);
      check(arm_seen == arm_allowed && arm_allowed != '0, "arm pulses differ from ARM writes");
      for (int i = 0; i < 4; i++) begin
        bar_read(WT_REG_ARM + 16'(i * 8), 8, data);
        check(data == armed_model[i*64+:64], $sformatf(
              "ARM word %0d reads 0x%0h, armed 0x%0h", i, data, armed_model[i*64+:64]));
      end
      bar_read(WT_REG_ARM + 16'd20, 4, data);
      check(data == {32'd0, armed_model[191:160]}, "ARM word 2 upper dword");
    endtask

    static task automatic test_commit_settings();
      logic [63:0] data;
      $display("[%0t] commits with and without settings", $time);
      program_shadows();
      bar_write(WT_REG_COMMIT, 8, 64'h1a);
      bar_write(WT_REG_ORDER_ID, 8, 64'd99);
      host_idle();
      wait_commits("commit with settings");
      check(settings == m_line_settings && rule_enable && ver == m_line_ver,
            "settings not applied by the commit");
      check(settings.order_id_base != 64'd99, "a write after the commit reached its settings");
      bar_read(WT_REG_ACTIVE, 8, data);
      check(data == 64'(m_line_ver), $sformatf(
            "ACTIVE reads 0x%0h, expected 0x%0h", data, m_line_ver));
      bar_read(WT_REG_STATUS, 8, data);
      check(data == 64'h3, $sformatf("STATUS 0x%0h with rules enabled", data));
      bar_write(WT_REG_ORDER_ID, 8, 64'd77);
      bar_write(WT_REG_COMMIT, 8, 64'h00);
      host_idle();
      wait_commits("commit without settings");
      check(settings.order_id_base != 64'd77, "a commit without settings applied them");
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'd15, 16'd0});
      bar_write(WT_REG_TW_DATA, 8, 64'h15);
      host_idle();
      wait_commits("commit through the table window");
      check(settings.order_id_base == 64'd77, "commit record through TW_DATA");
      line_idle(1'b1);
    endtask

    // A commit queued behind table writes flips versions only after all of them (review DR-7)
    static task automatic test_commit_order();
      logic [63:0] data;
      wt_ver_t ver_before;
      $display("[%0t] commit behind queued table writes", $time);
      busy_mode = 2;
      busy_force = '0;
      busy_force.image[!ver.image] = 1'b1;
      busy_force.tmpl[!ver.tmpl] = 1'b1;
      repeat (10) @(posedge clk);
      ver_before = ver;
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_MAP), 16'h0040});
      for (int i = 0; i < 3; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_BUCKET), 16'h0800});
      for (int i = 0; i < 6; i++) begin
        bar_write(WT_REG_TW_DATA, 4, 64'($urandom));
        bar_write(WT_REG_TW_DATA + 16'd4, 4, 64'($urandom));
      end
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_TDATA), 16'h0100});
      for (int i = 0; i < 4; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      bar_write(WT_REG_COMMIT, 8, 64'h0d);
      host_idle();
      repeat (200) @(posedge clk_host);
      check(ver == ver_before, "versions flipped while writes were held");
      check(line_q.size() == 11, $sformatf("%0d records still queued, expected 11", line_q.size()));
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_PENDING] && !data[ST_OVERRUN], $sformatf(
            "STATUS 0x%0h does not show the pending commit", data));
      bar_read(WT_REG_COMMIT_COUNT, 8, data);
      check(data == 64'(m_applied - 1), $sformatf("COMMIT_COUNT %0d while the commit waits", data));
      bar_read(WT_REG_ACTIVE, 8, data);
      check(data == 64'(ver_before), "ACTIVE changed before the commit");

      // a second commit while one is pending is ignored and flagged
      bar_write(WT_REG_COMMIT, 8, 64'h02);
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_PENDING] && data[ST_OVERRUN], $sformatf(
            "STATUS 0x%0h after a commit written while one was pending", data));
      expect_read(WT_REG_COMMIT, 64'h02, "COMMIT reads the ignored value");

      busy_force.image = '0;
      repeat (200) @(posedge clk_host);
      check(ver == ver_before && line_q.size() == 5,
            "template writes or the commit passed a busy version");
      busy_force = '0;
      wait_commits("commit behind writes");
      check(ver == m_line_ver && ver != ver_before, "versions did not flip after the writes");
      bar_read(WT_REG_STATUS, 8, data);
      check(data[ST_OVERRUN] && !data[ST_PENDING], $sformatf("STATUS 0x%0h after the commit", data
            ));
      bar_write(WT_REG_STATUS, 8, 64'h08);
      bar_read(WT_REG_STATUS, 8, data);
      check(!data[ST_OVERRUN], "COMMIT_OVERRUN not cleared by a write of 1");
      busy_mode = 0;
      line_idle(1'b1);
    endtask

    // Table writes right behind a commit wait until stories that latched the old version are seen
    static task automatic test_commit_guard();
      $display("[%0t] table writes right behind commits, with stories starting", $time);
      busy_mode = 3;
      story_pct = 8;
      story_length = 10;
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_TDATA), 16'h0200});
      for (int i = 0; i < 40; i++) begin
        bar_write(WT_REG_COMMIT, 8, 64'h01);
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
        host_idle();
        wait_commits("commit with writes behind it");
      end
      line_idle(1'b1);
      busy_mode = 0;
    endtask

    static task automatic test_events_and_counters();
      longint drops;
      $display("[%0t] events and counters", $time);
      start_event_epoch();
      event_pct = 30;
      event_on  = 1'b1;
      count_on  = 1'b1;
      repeat (600) @(posedge clk_host);
      event_on = 1'b0;
      check_counters("event burst with overflow", 1'b1, 0, 1, drops);
      start_event_epoch();
      event_pct = 2;
      event_on  = 1'b1;
      count_on  = 1'b1;
      reader_on = 1'b1;
      fork
        event_reader();
      join_none
      repeat (3000) @(posedge clk_host);
      event_on = 1'b0;
      count_on = 1'b0;
      repeat (100) @(posedge clk_host);
      stop_reader();
      check_counters("events read while produced", 1'b1, 0, 0, drops);
    endtask

    static task automatic test_backpressure();
      int ids[$];
      logic [63:0] data;
      $display("[%0t] completion backpressure", $time);
      cc_ready_pct = 0;
      cq_blocked_cycles = 0;
      for (int i = 0; i < 12; i++) begin
        ids.push_back(read_nb(WT_REG_FILTER + 16'(i * 8), 8, 1'b1));
      end
      ids.push_back(read_nb(WT_REG_ACTIVE, 8, 1'b1));
      repeat (100) @(posedge clk_host);
      check(cq_blocked_cycles > 50, "cq_ready stayed high with the completion path full");
      check(req_q.size() + int'(driving) >= 6, "requests accepted beyond the completion room");
      cc_ready_pct = 30;
      foreach (ids[i]) begin
        wait_result(ids[i], data);
      end
      cc_ready_pct = 100;
    endtask

    static task automatic test_random(input int operations);
      longint drops;
      $display("[%0t] random traffic, %0d operations", $time, operations);
      start_event_epoch();
      busy_mode = 3;
      story_pct = $urandom_range(20, 2);
      story_length = $urandom_range(60, 8);
      armed_churn = 1'b1;
      event_pct = 3;
      event_on = 1'b1;
      count_on = 1'b1;
      cc_ready_pct = 70;
      idle_pct = 30;
      reader_on = 1'b1;
      fork
        event_reader();
      join_none
      random_traffic(operations);
      random_done();
      stop_reader();
      cc_ready_pct = 100;
      busy_mode = 0;
      armed_churn = 1'b0;
      line_idle(1'b1);
      check_counters("random traffic", 1'b1, 0, 0, drops);
      check((arm_seen & ~arm_allowed) == '0 && (arm_required & ~arm_seen) == '0,
            "arm pulses differ from the ARM writes");
      idle_pct = 20;
    endtask

    static task automatic test_host_reset();
      longint drops;
      logic [63:0] data;
      wt_ver_t line_ver;
      wt_settings_t line_settings;
      int in_reset_before;
      int applied_before;
      longint release_cycle;
      $display("[%0t] host reset alone in mid-traffic", $time);
      program_shadows();
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_OUTPUT), 16'h0000});
      bar_write(WT_REG_COMMIT, 8, 64'h13);
      host_idle();
      wait_commits("commit before host reset");
      line_idle(1'b1);
      line_ver = ver;
      line_settings = settings;
      applied_before = m_applied;
      start_event_epoch();
      busy_mode = 1;
      event_pct = 4;
      event_on = 1'b1;
      count_on = 1'b1;
      random_commits = 1'b0;
      random_side_effects = 1'b0;
      in_reset_serial.delete();
      in_reset_before = events_in_host_reset;
      fork
        random_traffic(200);
      join_none
      repeat (60) @(posedge clk_host);
      event_pct = 12;
      host_reset(30);
      // requests waiting at the port when the reset ends
      void'(read_nb(WT_REG_ID, 8, 1'b1));
      void'(read_nb(WT_REG_LOADER, 8, 1'b1));
      write_nb(WT_REG_ORDER_ID, 8, 64'h0f0f_0f0f_a5a5_a5a5);
      void'(read_nb(WT_REG_ORDER_ID, 8, 1'b1));
      void'(read_nb(WT_REG_COMMIT_COUNT, 8, 1'b1));
      check(ver == line_ver && settings == line_settings, "line settings changed in host reset");
      host_release();
      release_cycle = host_cycle;
      repeat (20) @(posedge clk_host);
      check(first_accept_cycle > 0 && first_accept_cycle - release_cycle <= 8, $sformatf(
            "first request after host reset accepted %0d cycles after release",
            first_accept_cycle - release_cycle
            ));
      wait fork;
      random_done();
      busy_mode = 0;
      event_pct = 4;
      check(events_in_host_reset > in_reset_before, "no events were produced during host reset");
      repeat (300) @(posedge clk);
      check(ver == line_ver && settings == line_settings && rule_enable,
            "line settings lost across host reset");
      bar_read(WT_REG_COMMIT_COUNT, 8, data);
      check(data == 64'(applied_before), $sformatf("COMMIT_COUNT %0d after host reset", data));
      bar_read(WT_REG_STATUS, 8, data);
      check(data[2:0] == 3'h3, $sformatf("STATUS 0x%0h after host reset", data));
      bar_read(WT_REG_ACTIVE, 8, data);
      check(data == 64'(ver), "ACTIVE after host reset");
      expect_read(WT_REG_LOADER, {32'(m_discarded), 32'd1}, "LOADER discards after host reset");
      check_counters("host reset", 1'b0, 256 + 8 + 2 + 2 * EVENT_SOURCES,
                     events_in_host_reset - in_reset_before, drops);
      line_idle(1'b0);
      // the loader works again after RESUME
      bar_write(WT_REG_LOADER, 8, LOADER_RESUME);
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_RULE), 16'h0020});
      bar_write(WT_REG_TW_DATA, 8, 64'hc0de_c0de_0000_0001);
      bar_write(WT_REG_COMMIT, 8, 64'h02);
      host_idle();
      wait_commits("commit after host reset");
      line_idle(1'b1);
      random_commits = 1'b1;
      random_side_effects = 1'b1;
    endtask

    // A line reset during a table load discards the rest of the load and its commit
    static task automatic test_line_reset();
      longint drops;
      logic [63:0] data;
      int twr_before;
      int received_before;
      longint serial_mark;
      $display("[%0t] line reset alone during a table load", $time);
      program_shadows();
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_OUTPUT), 16'h0000});
      bar_write(WT_REG_COMMIT, 8, 64'h1f);
      host_idle();
      wait_commits("commit before line reset");
      line_idle(1'b1);
      start_event_epoch();
      event_pct = 3;
      event_on = 1'b1;
      count_on = 1'b1;
      busy_mode = 2;
      busy_force = '0;
      busy_force.image[!ver.image] = 1'b1;
      random_commits = 1'b0;
      random_side_effects = 1'b0;
      m_held_known = 1'b0;
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_MAP), 16'h0000});
      for (int i = 0; i < 8; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_BUCKET), 16'h0000});
      for (int i = 0; i < 10; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      host_idle();
      repeat (50) @(posedge clk_host);
      check(line_q.size() == 10, $sformatf(
            "%0d bucket records queued before the reset", line_q.size()));
      fork
        random_traffic(100);
      join_none
      repeat (10) @(posedge clk_host);
      for (int i = 0; i < 2000 && !line_read_in_flight; i++) begin
        @(posedge clk_host);
      end
      check(line_read_in_flight, "no line register read in flight for the line reset");
      twr_before = twr_seen;
      line_reset_start();
      busy_force = '0;
      // the rest of the load and its commit arrive while the line is in reset
      for (int i = 0; i < 10; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      bar_write(WT_REG_COMMIT, 8, 64'h1f);
      repeat (4) @(posedge clk_host);
      bar_read(WT_REG_STATUS, 8, data);
      check(data[2:0] == 3'h0, $sformatf("STATUS 0x%0h in line reset", data));
      bar_read(WT_REG_ACTIVE, 8, data);
      check(data == 64'd0, "ACTIVE reads its reset value in line reset");
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_STORIES) * 8), 8, data);
      check(data == 64'd0, "a counter reads its reset value in line reset");
      bar_read(WT_REG_KILL, 8, data);
      check(data == 64'd0, "KILL reads its reset value in line reset");
      repeat (20) @(negedge clk);
      first_stimulus = 1'b1;
      count_on = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk_host);
      bar_read(WT_REG_LOADER, 8, data);
      check(data[0], $sformatf("LOADER 0x%0h right after line reset", data));
      wait fork;
      random_done();
      m_line_resets++;
      m_line_resets_known = 1'b1;
      for (int i = 0; i < 10; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      bar_write(WT_REG_COMMIT, 8, 64'h1f);
      host_idle();
      repeat (300) @(posedge clk_host);
      check(twr_seen == twr_before, $sformatf(
            "%0d records presented after the line reset", twr_seen - twr_before));
      check(ver == '0 && settings == '0 && !rule_enable, "line settings not reset, or committed");
      bar_read(WT_REG_LOADER, 8, data);
      check(data[0] && data[63:32] >= 32'd11, $sformatf("LOADER 0x%0h after line reset", data));
      bar_read(WT_REG_STATUS, 8, data);
      check(data[2:0] == 3'h1, $sformatf("STATUS 0x%0h after line reset", data));
      expect_read(WT_REG_COMMIT_COUNT, 64'd0, "COMMIT_COUNT after line reset");
      expect_read(WT_REG_ACTIVE, 64'd0, "ACTIVE after line reset");
      check(m_applied == 0 && line_q.size() == 0, "model queued records while discarding");
      serial_mark = first_event_after_reset;
      received_before = line_reset_seen;
      check_counters("line reset", 1'b1, 0, 0, drops);
      check(serial_mark >= 0 && first_event_after_reset == -2,
            "event of the first line cycle after reset was not delivered");
      // resume and load again
      bar_write(WT_REG_LOADER, 8, LOADER_RESUME);
      m_held_known = 1'b1;
      expect_read(WT_REG_LOADER, 64'd0, "LOADER after RESUME");
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_ROOT), 16'h0000});
      for (int i = 0; i < 6; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
      end
      bar_write(WT_REG_COMMIT, 8, 64'h18);
      host_idle();
      wait_commits("commit after RESUME");
      line_idle(1'b1);
      check(ver == m_line_ver && settings == m_line_settings && rule_enable,
            "commit after RESUME not applied");
      busy_mode = 0;
      random_commits = 1'b1;
      random_side_effects = 1'b1;
    endtask

    // H2C0 RECORDS
    static function automatic void h2c_record(input logic [63:0] data, input logic [63:0] meta,
                                              input bit alternate);
      line_exp_t  entry;
      wt_commit_t commit;
      h2c_q.push_back(data);
      h2c_last_q.push_back(1'b0);
      h2c_q.push_back(meta);
      h2c_last_q.push_back(1'b0);
      if (!meta[63]) begin
        return;
      end
      if (m_held) begin
        m_discarded++;
      end else if (meta[19:16] == 4'd15) begin
        // a commit from H2C0 waits for a pending one instead of setting COMMIT_OVERRUN
        commit = wt_commit_t'(data[4:0]);
        m_line_ver = m_line_ver ^ commit.flip;
        if (commit.settings) begin
          m_line_settings = shadow_settings();
        end
        entry = blank_entry();
        entry.commit = 1'b1;
        entry.ver = m_line_ver;
        entry.settings = m_line_settings;
        line_q.push_back(entry);
        m_pending = 1'b1;
        m_applied++;
      end else if (meta[19:16] <= 4'd7) begin
        entry = blank_entry();
        entry.table_id = wt_table_e'(meta[19:16]);
        entry.addr = meta[15:0];
        entry.data = data;
        if (alternate) begin
          alt_q.push_back(entry);
        end else begin
          line_q.push_back(entry);
        end
      end
    endfunction

    static function automatic logic [63:0] h2c_meta(input int table_id, input int addr);
      return {1'b1, 43'd0, 4'(table_id), 16'(addr)};
    endfunction

    static task automatic h2c_idle();
      int waited;
      waited = 0;
      while (h2c_q.size() != 0 || alt_q.size() != 0) begin
        @(posedge clk_host);
        waited++;
        if (waited > 50000) begin
          fail($sformatf(
               "H2C0 did not drain, %0d beats and %0d records left", h2c_q.size(), alt_q.size()));
          h2c_q.delete();
          h2c_last_q.delete();
          alt_q.delete();
          return;
        end
      end
    endtask

    static task automatic test_h2c_records();
      logic [63:0] data;
      int twr_before;
      $display("[%0t] table-write records from H2C0", $time);
      // tables, padding and reserved ids, then a settings commit from the stream
      program_shadows();
      h2c_valid_pct = 100;
      for (int i = 0; i < 6; i++) begin
        h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_MAP, 8 + i), 1'b0);
      end
      h2c_record({$urandom, $urandom}, {1'b0, 63'(h2c_meta(WT_TBL_RULE, 3))}, 1'b0);
      h2c_record({$urandom, $urandom}, h2c_meta(9, 5), 1'b0);
      for (int i = 0; i < 4; i++) begin
        h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_RULE, 4 * i), 1'b0);
      end
      h2c_record(64'h16, h2c_meta(WT_TBL_COMMIT, 0), 1'b0);
      h2c_idle();
      wait_commits("settings commit from H2C0");
      line_idle(1'b1);
      check(ver == m_line_ver && settings == m_line_settings, "H2C0 commit not applied");
      // a commit behind a pending commit waits and raises no overrun
      for (int n = 0; n < 2; n++) begin
        for (int i = 0; i < 3; i++) begin
          h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_TDATA, 16 * n + i), 1'b0);
        end
        h2c_record(64'h01, h2c_meta(WT_TBL_COMMIT, 0), 1'b0);
      end
      h2c_idle();
      wait_commits("two commits from H2C0");
      line_idle(1'b1);
      bar_read(WT_REG_STATUS, 8, data);
      check(!data[ST_OVERRUN], "H2C0 commit behind a pending one set COMMIT_OVERRUN");
      // a lone beat with last ends its pair, and the next record is whole
      h2c_q.push_back({$urandom, $urandom});
      h2c_last_q.push_back(1'b1);
      h2c_record(64'hfeed_0000_0000_0001, h2c_meta(WT_TBL_OUTPUT, 77), 1'b0);
      h2c_idle();
      line_idle(1'b1);
      // both sources load together, each keeping its own order
      twr_before = twr_seen;
      h2c_valid_pct = 60;
      for (int i = 0; i < 40; i++) begin
        h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_TDATA, 300 + i), 1'b1);
      end
      bar_write(WT_REG_TW_ADDR, 8, {44'd0, 4'(WT_TBL_OUTPUT), 16'h0100});
      for (int i = 0; i < 30; i++) begin
        bar_write(WT_REG_TW_DATA, 8, {$urandom, $urandom});
        if (i % 3 == 0) begin
          void'(read_nb(WT_REG_FILTER, 8, 1'b1));
        end
      end
      host_idle();
      h2c_idle();
      line_idle(1'b1);
      check(twr_seen - twr_before == 70, $sformatf(
            "%0d records from the merged load, expected 70", twr_seen - twr_before));
      h2c_valid_pct = 100;
      random_done();
    endtask

    // DMA REGISTER FORWARDING
    static task automatic test_dma_forward();
      logic [63:0] data;
      int accesses_before;
      wt_reg_req_t access;
      wt_req_hdr_t hdr;
      $display("[%0t] DMA and MSI-X register forwarding", $time);
      dma_log.delete();
      bar_write(16'h1208, 8, 64'h0123_4567_89ab_cdef);
      bar_write(16'h120c, 4, 64'h0000_0000_dead_beef);
      bar_write(16'h2010, 4, 64'h0000_0000_0bad_f00d);
      expect_read(16'h1208, 64'hdead_beef_89ab_cdef, "DMA register after two writes");
      bar_read(16'h2010, 4, data);
      check(data == 64'h0bad_f00d, "MSI-X lower dword read");
      bar_read(16'h2ff8, 8, data);
      host_idle();
      check(dma_log.size() == 6, $sformatf("%0d DMA register accesses, expected 6", dma_log.size()
            ));
      if (dma_log.size() == 6) begin
        access = dma_log[0];
        check(
            access.write && access.addr == 14'h1208 && access.be == 8'hff &&
                  access.data == 64'h0123_4567_89ab_cdef,
            "8-byte DMA write forwarded");
        access = dma_log[1];
        check(
            access.write && access.addr == 14'h1208 && access.be == 8'hf0 &&
                  access.data[63:32] == 32'hdead_beef,
            "upper dword DMA write forwarded");
        access = dma_log[2];
        check(
            access.write && access.addr == 14'h2010 && access.be == 8'h0f &&
                  access.data[31:0] == 32'h0bad_f00d,
            "lower dword MSI-X write forwarded");
        access = dma_log[3];
        check(!access.write && access.addr == 14'h1208 && access.be == 8'hff,
              "8-byte read forwarded");
        access = dma_log[4];
        check(!access.write && access.addr == 14'h2010 && access.be == 8'h0f,
              "dword read forwarded");
        access = dma_log[5];
        check(!access.write && access.addr == 14'h2ff8, "top of the DMA range forwarded");
      end
      // unsupported and out-of-range requests stay in the completer
      accesses_before = dma_accesses;
      hdr = make_hdr(WT_TLP_MWR, 16'h1010, 2, 4'hf, 4'hf);
      hdr.poisoned = 1'b1;
      void'(issue(hdr, 64'h1, 1, 1'b1));
      hdr = make_hdr(WT_TLP_MRD, 16'h1010, 2, 4'hf, 4'h7);
      void'(issue(hdr, '0, 1, 1'b1));
      expect_read(16'h3000, 64'd0, "offset above the DMA range");
      expect_read(16'h0ff8, 64'd0, "offset below the DMA range");
      host_idle();
      check(dma_accesses == accesses_before,
            "unsupported or outside request forwarded to the DMA unit");
      bar_write(WT_REG_STATUS, 8, 64'h10);
      random_done();
    endtask

    // EVENT RECORDS ON C2H0
    static task automatic test_event_dma();
      longint drops;
      longint pulses;
      longint counted;
      int records;
      logic [63:0] data;
      $display("[%0t] event records on C2H0", $time);
      start_event_epoch();
      pulses  = err_pulses;
      counted = counted_received;
      records = c2h_event_records;
      bar_write(WT_REG_CONTROL, 8, 64'h1);
      host_idle();
      c2h_event_ready_pct = 70;
      event_pct = 4;
      event_on = 1'b1;
      count_on = 1'b1;
      for (int i = 0; i < 20; i++) begin
        repeat (100) @(posedge clk_host);
        bar_read(REG_EVENT_DATA + 16'(8 * (i % 7)), 8, data);
        check(data == '0, "event window not zero while records go to C2H0");
        bar_read(REG_EVENT_LAST, 8, data);
        check(data == '0, "event window pop read not zero while records go to C2H0");
      end
      event_on = 1'b0;
      count_on = 1'b0;
      for (int i = 0; i < 100; i++) begin
        repeat (100) @(posedge clk_host);
        bar_read(REG_EVENT_STATUS, 8, data);
        if (data == '0) break;
      end
      check(data == '0, $sformatf("%0d records left in the FIFO with C2H0 running", data));
      check(c2h_event_records - records > 20, "few event records on C2H0");
      // a record stays in the FIFO while C2H0 holds its ready low, and the window takes it back
      c2h_event_ready_pct = 0;
      event_on = 1'b1;
      repeat (60) @(posedge clk_host);
      event_on = 1'b0;
      bar_write(WT_REG_CONTROL, 8, 64'h0);
      host_idle();
      repeat (20) @(posedge clk_host);
      c2h_event_ready_pct = 100;
      check_counters("events on C2H0", 1'b1, 0, 0, drops);
      check(err_pulses - pulses == counted_received - counted, $sformatf(
            "%0d error event pulses for %0d records of counted kinds",
            err_pulses - pulses,
            counted_received - counted
            ));
      check(counted_received - counted > 0, "no records of counted kinds");
    endtask

    // EVENT RECORDS WAITING FOR C2H0
    // The host domain leaves reset first, so the power-up LINE_RESET record waits in the FIFO.
    // It must stay there while EVENT_DMA is set and C2H0 takes no beat, and the window reads it
    // once EVENT_DMA is cleared. C2H0 then takes records and stops between two, and a GAP record
    // that follows must wait in the same way. The test ends the run.
    static task automatic test_event_wait();
      logic [63:0] data;
      wt_event_t record;
      bit got;
      int records;
      int received;
      $display("[%0t] event records waiting for C2H0", $time);
      c2h_event_ready_pct = 0;
      repeat (6) @(negedge clk_host);
      host_release();
      host_idle();
      repeat (8) @(negedge clk);
      rst_n = 1'b1;
      line_reset_records = 1;
      for (int i = 0; i < 40; i++) begin
        repeat (10) @(posedge clk_host);
        bar_read(REG_EVENT_STATUS, 8, data);
        if (data != '0) break;
      end
      check(data == 64'd1, $sformatf(
            "EVENT_STATUS %0d after power-up, expected the LINE_RESET record", data));

      // C2H0 never runs
      bar_write(WT_REG_CONTROL, 8, 64'h1);
      host_idle();
      for (int i = 0; i < 10; i++) begin
        repeat (10) @(posedge clk_host);
        bar_read(REG_EVENT_STATUS, 8, data);
        check(data == 64'd1, $sformatf(
              "EVENT_STATUS %0d with EVENT_DMA set and C2H0 taking no beat", data));
      end
      bar_read(REG_EVENT_DATA, 8, data);
      check(data == '0, "event window not zero while EVENT_DMA is set");
      bar_write(WT_REG_CONTROL, 8, 64'h0);
      host_idle();
      bar_read(REG_EVENT_STATUS, 8, data);
      check(data == 64'd1, $sformatf(
            "EVENT_STATUS %0d after EVENT_DMA was cleared, expected 1", data));
      read_event(got);
      check(got && line_reset_seen == 1, "the LINE_RESET record was not read through the window");

      // C2H0 takes records, then stops between two
      start_event_epoch();
      records = c2h_event_records;
      bar_write(WT_REG_CONTROL, 8, 64'h1);
      host_idle();
      c2h_event_ready_pct = 100;
      event_pct = 4;
      event_on = 1'b1;
      repeat (2000) @(posedge clk_host);
      event_on = 1'b0;
      for (int i = 0; i < 100; i++) begin
        repeat (50) @(posedge clk_host);
        bar_read(REG_EVENT_STATUS, 8, data);
        if (data == '0 && !c2h_event.valid) break;
      end
      check(data == '0 && !c2h_event.valid, $sformatf(
            "%0d records left with C2H0 taking every beat", data));
      check(c2h_event_records - records > 20, $sformatf(
            "%0d event records on C2H0", c2h_event_records - records));
      c2h_event_ready_pct = 0;
      repeat (20) @(posedge clk_host);
      records = c2h_event_records;
      received = events_received;

      // a GAP record after the stop
      record = make_event(0);
      record.kind = WT_EV_GAP;
      event_inject.push_back(record);
      for (int i = 0; i < 40; i++) begin
        repeat (10) @(posedge clk_host);
        bar_read(REG_EVENT_STATUS, 8, data);
        if (data != '0) break;
      end
      check(data == 64'd1, $sformatf(
            "EVENT_STATUS %0d with a GAP record produced after C2H0 stopped", data));
      for (int i = 0; i < 10; i++) begin
        repeat (10) @(posedge clk_host);
        bar_read(REG_EVENT_STATUS, 8, data);
        check(data == 64'd1, $sformatf(
              "EVENT_STATUS %0d with the GAP record waiting and C2H0 stopped", data));
      end
      bar_write(WT_REG_CONTROL, 8, 64'h0);
      host_idle();
      bar_read(REG_EVENT_STATUS, 8, data);
      check(data == 64'd1, $sformatf(
            "EVENT_STATUS %0d after EVENT_DMA was cleared, expected the GAP record", data));
      read_event(got);
      check(got && events_received == received + 1,
            "the GAP record was not read through the window");

      // C2H0 runs again, and no record may follow there
      c2h_event_ready_pct = 100;
      repeat (200) @(posedge clk_host);
      check(c2h_event_records == records, $sformatf(
            "%0d records sent on C2H0 after it stopped, with EVENT_DMA clear",
            c2h_event_records - records));
      bar_read(REG_EVENT_STATUS, 8, data);
      check(data == '0, $sformatf("EVENT_STATUS %0d at the end", data));
      host_idle();
      if (errors == 0 && checks > 0) begin
        $display("PASS tb_wt_csr (event records waiting for C2H0, %0d checks)", checks);
        $finish;
      end else begin
        $display("FAIL tb_wt_csr: %0d errors, first: %s", errors, first_error);
        $fatal(1, "tb_wt_csr failed");
      end
    endtask

    // A line reset while C2H1 sends a record, and the loader discarding H2C0 records after it
    static task automatic test_capture_reset();
      longint drops;
      logic [63:0] data;
      int records_before;
      int waited;
      $display("[%0t] line reset while C2H1 sends a capture record", $time);
      bar_write(WT_REG_CONTROL, 8, 64'h2);
      host_idle();
      repeat (10) @(posedge clk_host);
      start_event_epoch();
      c2h_capture_ready_pct = 25;
      cap_cut_mode = 1'b1;
      cap_cut_seen = 0;
      capture_story(0, 256, 0, 256, 1'b0, 0, 1'b1);
      waited = 0;
      while (cap_words.size() < 6 && waited < 5000) begin
        @(posedge clk_host);
        waited++;
      end
      check(cap_words.size() >= 6, "capture record did not start on C2H1");
      line_reset_start();
      repeat (20) @(negedge clk);
      rst_n = 1'b1;
      m_line_resets++;
      repeat (600) @(posedge clk_host);
      check(cap_cut_seen == 1, $sformatf("%0d cut C2H1 records, expected 1", cap_cut_seen));
      cap_cut_mode = 1'b0;
      for (int l = 0; l < 2; l++) begin
        cap_exp_words[l].delete();
        cap_exp_beats[l].delete();
        cap_exp_id[l].delete();
      end
      // capture runs again after the reset
      c2h_capture_ready_pct = 100;
      records_before = cap_records;
      capture_story(1, 77, 3, 77, 1'b0, 1, 1'b1);
      repeat (300) @(posedge clk_host);
      check(cap_records == records_before + 1 && cap_exp_id[1].size() == 0,
            "capture record after the line reset missing");
      // H2C0 records are discarded and counted until RESUME
      h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_MAP, 3), 1'b0);
      h2c_record({$urandom, $urandom}, h2c_meta(12, 3), 1'b0);
      h2c_record(64'h01, h2c_meta(WT_TBL_COMMIT, 0), 1'b0);
      h2c_record('0, '0, 1'b0);
      h2c_idle();
      repeat (50) @(posedge clk_host);
      expect_read(WT_REG_LOADER, {32'(m_discarded), 32'd1}, "LOADER counts discarded H2C0 records");
      check(m_discarded == 3, "model discard count");
      bar_write(WT_REG_LOADER, 8, LOADER_RESUME);
      h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_RULE, 9), 1'b0);
      h2c_record(64'h02, h2c_meta(WT_TBL_COMMIT, 0), 1'b0);
      h2c_idle();
      host_idle();
      wait_commits("H2C0 commit after RESUME");
      line_idle(1'b1);
      check_counters("capture line reset", 1'b1, 0, 0, drops);
      // stories won during a host reset are counted as dropped, and CONTROL is cleared by it
      bar_write(WT_REG_CONTROL, 8, 64'h2);
      host_idle();
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), 8, data);
      fork
        host_reset(200);
        begin
          repeat (20) @(negedge clk);
          capture_story(0, 60, 2, 60, 1'b0, 1, 1'b0);
          capture_story(1, 20, 0, 20, 1'b0, 0, 1'b0);
        end
      join
      // an H2C0 record waiting when the reset ends is taken and discarded
      h2c_record({$urandom, $urandom}, h2c_meta(WT_TBL_RULE, 1), 1'b0);
      host_release();
      h2c_idle();
      expect_read(WT_REG_LOADER, {32'd1, 32'd1}, "LOADER after an H2C0 record in the first cycle");
      bar_write(WT_REG_LOADER, 8, LOADER_RESUME);
      capture_story(0, 30, 0, 30, 1'b0, 0, 1'b0);
      repeat (50) @(posedge clk_host);
      expect_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), data + 64'd2,
                  "CAPTURE_DROPPED after stories in host reset");
      expect_read(WT_REG_CONTROL, 64'd0, "CONTROL after host reset");
      count_total[WT_CNT_CAPTURE_DROPPED] += 2;
      random_done();
    endtask

    // HEADLINE CAPTURE
    static function automatic logic [63:0] capture_word0(input int length, input int lane,
                                                         input wt_story_rec_t record,
                                                         input bit truncated, input bit fcs_bad);
      logic [63:0] word;
      word = '0;
      word[8:0] = 9'(length);
      word[13:9] = 5'(1 + (length + 31) / 32);
      word[16] = 1'(lane);
      word[18:17] = record.feed;
      word[19] = truncated;
      word[20] = fcs_bad;
      word[29:24] = record.category;
      word[47:40] = record.story;
      return word;
    endfunction

    // One winning story on a lane, as the arbiter presents it, with the record it should give
    static task automatic capture_story(input int lane, input int length, input int offset,
                                        input int received, input bit fcs_bad,
                                        input int verdict_delay, input bit expect_record);
      wt_story_rec_t record;
      logic [7:0] bytes[$];
      logic [63:0] word;
      int beats;
      int unit_count;
      bit truncated;
      record = '0;
      record.valid = 1'b1;
      record.lane = 1'(lane);
      record.story = 8'(cap_story_number);
      cap_story_number++;
      record.feed = 2'($urandom);
      record.category = 6'($urandom);
      record.seq = {$urandom, $urandom};
      record.story_id = cap_story_id;
      cap_story_id++;
      record.hl_length = 9'(length);
      record.tod_frame = {$urandom, $urandom};
      if (received > length) begin
        received = length;
      end
      truncated = received < length;
      for (int i = 0; i < received; i++) begin
        bytes.push_back(8'($urandom));
      end
      if (expect_record) begin
        unit_count = 1 + (received + 31) / 32;
        cap_exp_words[lane].push_back(capture_word0(received, lane, record, truncated, fcs_bad));
        cap_exp_words[lane].push_back(record.seq);
        cap_exp_words[lane].push_back(record.story_id);
        cap_exp_words[lane].push_back(record.tod_frame);
        for (int w = 0; w < (unit_count - 1) * 4; w++) begin
          word = '0;
          for (int b = 0; b < 8; b++) begin
            if (8 * w + b < received) word[8*b+:8] = bytes[8*w+b];
          end
          cap_exp_words[lane].push_back(word);
        end
        cap_exp_beats[lane].push_back(unit_count * 4);
        cap_exp_id[lane].push_back(record.story_id);
      end
      cap_sent++;
      beats = (received == 0) ? 1 : (offset + received + 7) / 8;
      for (int k = 0; k < beats; k++) begin
        wt_lane_beat_t beat;
        @(negedge clk);
        beat = '0;
        beat.valid = 1'b1;
        beat.start = k == 0;
        beat.last = k == beats - 1;
        beat.trunc = truncated && k == beats - 1;
        beat.story = record.story;
        beat.data = {$urandom, $urandom};
        beat.stamp = 16'(line_cycle);
        for (int b = 0; b < 8; b++) begin
          int index;
          index = 8 * k + b - offset;
          if (index >= 0 && index < received) begin
            beat.keep[b] = 1'b1;
            beat.data[8*b+:8] = bytes[index];
          end
        end
        beat_drv[lane] = beat;
        story_drv[lane] = (k == 0) ? record : '0;
        verdict_drv[lane] = '0;
        if (k == beats - 1 && verdict_delay == 0) begin
          verdict_drv[lane] = '{
              valid: 1'b1,
              lane: 1'(lane),
              story: record.story,
              fcs_bad: fcs_bad,
              trunc: truncated
          };
        end
      end
      for (int d = 1; d <= verdict_delay; d++) begin
        @(negedge clk);
        beat_drv[lane] = '0;
        story_drv[lane] = '0;
        verdict_drv[lane] = '0;
        if (d == verdict_delay) begin
          verdict_drv[lane] = '{
              valid: 1'b1,
              lane: 1'(lane),
              story: record.story,
              fcs_bad: fcs_bad,
              trunc: truncated
          };
        end
      end
      @(negedge clk);
      beat_drv[lane] = '0;
      story_drv[lane] = '0;
      verdict_drv[lane] = '0;
      // the rest of the frame and the next frame's headers
      repeat ($urandom_range(14, 10) + cap_gap) @(negedge clk);
    endtask

    static function automatic void check_capture_record(input logic [63:0] words[$]);
      int lane;
      int beats;
      lane  = int'(words[0][16]);
      beats = int'(words[0][13:9]) * 4;
      cap_records++;
      check(words.size() == beats, $sformatf(
            "C2H1 record of %0d beats, its header gives %0d", words.size(), beats));
      while (cap_exp_id[lane].size() != 0 && cap_exp_id[lane][0] != words[2]) begin
        for (int i = 0; i < cap_exp_beats[lane][0]; i++) begin
          void'(cap_exp_words[lane].pop_front());
        end
        void'(cap_exp_beats[lane].pop_front());
        void'(cap_exp_id[lane].pop_front());
        cap_skipped++;
      end
      if (cap_exp_id[lane].size() == 0) begin
        fail($sformatf("C2H1 record of story ID 0x%0h not expected on lane %0d", words[2], lane));
        return;
      end
      check(cap_exp_beats[lane][0] == words.size(), $sformatf(
            "C2H1 record of %0d beats, expected %0d", words.size(), cap_exp_beats[lane][0]));
      for (int i = 0; i < cap_exp_beats[lane][0]; i++) begin
        logic [63:0] expected;
        expected = cap_exp_words[lane].pop_front();
        if (i < words.size()) begin
          check(words[i] == expected, $sformatf(
                "C2H1 story ID 0x%0h word %0d is 0x%0h, expected 0x%0h",
                words[2],
                i,
                words[i],
                expected
                ));
        end
      end
      void'(cap_exp_beats[lane].pop_front());
      void'(cap_exp_id[lane].pop_front());
    endfunction

    static task automatic capture_drain(input string what, input longint dropped_before,
                                        input int skipped_before, input int sent_before,
                                        input int records_before, input bit allow_drops,
                                        output longint dropped);
      logic [63:0] data;
      int left;
      repeat (1500) @(posedge clk_host);
      left = 0;
      for (int l = 0; l < 2; l++) begin
        left += cap_exp_id[l].size();
        cap_exp_words[l].delete();
        cap_exp_beats[l].delete();
        cap_exp_id[l].delete();
      end
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), 8, data);
      dropped = longint'(data) - dropped_before;
      count_total[WT_CNT_CAPTURE_DROPPED] += dropped;
      check(cap_words.size() == 0, $sformatf("%s: C2H1 record left open", what));
      check(dropped == longint'(cap_skipped - skipped_before + left), $sformatf(
            "%s: %0d records missing on C2H1, %0d counted as dropped",
            what,
            cap_skipped - skipped_before + left,
            dropped
            ));
      check(
          cap_records - records_before + cap_skipped - skipped_before + left ==
                cap_sent - sent_before,
          $sformatf(
          "%s: %0d stories, %0d records, %0d missing",
          what,
          cap_sent - sent_before,
          cap_records - records_before,
          cap_skipped - skipped_before + left
          ));
      check(allow_drops || dropped == 0, $sformatf("%s: %0d records dropped", what, dropped));
      $display("[%0t] %s: stories %0d records %0d dropped %0d", $time, what,
               cap_sent - sent_before, cap_records - records_before, dropped);
    endtask

    static task automatic test_capture();
      logic [63:0] data;
      longint dropped_before;
      int skipped_before;
      int sent_before;
      int records_before;
      int beats_before;
      longint dropped;
      static int directed_length[12] = '{1, 7, 8, 9, 31, 32, 33, 64, 100, 200, 255, 256};
      $display("[%0t] headline capture", $time);
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), 8, data);
      dropped_before = longint'(data);
      // capture off: no record and nothing counted
      bar_write(WT_REG_CONTROL, 8, 64'h0);
      host_idle();
      repeat (10) @(posedge clk_host);
      beats_before = cap_beats;
      for (int i = 0; i < 3; i++) begin
        capture_story(0, 40, i, 40, 1'b0, 1, 1'b0);
      end
      repeat (300) @(posedge clk_host);
      check(cap_beats == beats_before, "C2H1 records with CAPTURE clear");
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), 8, data);
      check(data == 64'(dropped_before), "CAPTURE_DROPPED counted with CAPTURE clear");
      // directed lengths and offsets on both lanes, with truncation and bad FCS
      bar_write(WT_REG_CONTROL, 8, 64'h2);
      host_idle();
      repeat (10) @(posedge clk_host);
      skipped_before = cap_skipped;
      sent_before = cap_sent;
      records_before = cap_records;
      c2h_capture_ready_pct = 100;
      // spaced so that C2H1 keeps up with both lanes
      cap_gap = 80;
      fork
        begin
          foreach (directed_length[i]) begin
            capture_story(0, directed_length[i], i % 8, directed_length[i], 1'b0, i % 4, 1'b1);
          end
        end
        begin
          capture_story(1, 100, 3, 37, 1'b0, 0, 1'b1);
          capture_story(1, 50, 0, 0, 1'b0, 0, 1'b1);
          capture_story(1, 256, 7, 255, 1'b1, 0, 1'b1);
          capture_story(1, 40, 5, 40, 1'b1, 2, 1'b1);
          capture_story(1, 1, 7, 1, 1'b0, 3, 1'b1);
          for (int i = 0; i < 8; i++) begin
            capture_story(1, $urandom_range(256, 1), $urandom_range(7, 0), 256, 1'b0, 1, 1'b1);
          end
        end
      join
      cap_gap = 0;
      capture_drain("capture, directed", dropped_before, skipped_before, sent_before,
                    records_before, 1'b0, dropped);
      // C2H1 held off: the FIFOs fill, and whole records are dropped and counted
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), 8, data);
      dropped_before = longint'(data);
      skipped_before = cap_skipped;
      sent_before = cap_sent;
      records_before = cap_records;
      c2h_capture_ready_pct = 0;
      fork
        for (int i = 0; i < 12; i++) capture_story(0, 256, i % 8, 256, 1'b0, 0, 1'b1);
        for (int i = 0; i < 12; i++) capture_story(1, 200, 0, 200, 1'b0, 1, 1'b1);
      join
      c2h_capture_ready_pct = 60;
      capture_drain("capture, C2H1 held off", dropped_before, skipped_before, sent_before,
                    records_before, 1'b1, dropped);
      check(dropped > 0, "no capture record dropped with C2H1 held off");
      // random stories against random backpressure
      bar_read(WT_REG_COUNTER + 16'(int'(WT_CNT_CAPTURE_DROPPED) * 8), 8, data);
      dropped_before = longint'(data);
      skipped_before = cap_skipped;
      sent_before = cap_sent;
      records_before = cap_records;
      c2h_capture_ready_pct = 50;
      fork
        for (int i = 0; i < 25; i++) begin
          capture_story(0, $urandom_range(256, 1), $urandom_range(7, 0), 256, 1'($urandom_range(1, 0
                        )), $urandom_range(3, 0), 1'b1);
        end
        for (int i = 0; i < 25; i++) begin
          capture_story(1, $urandom_range(120, 1), $urandom_range(7, 0), $urandom_range(120, 0),
                        1'($urandom_range(1, 0)), $urandom_range(3, 0), 1'b1);
        end
      join
      capture_drain("capture, random", dropped_before, skipped_before, sent_before, records_before,
                    1'b1, dropped);
      c2h_capture_ready_pct = 100;
      bar_write(WT_REG_CONTROL, 8, 64'h0);
      random_done();
    endtask

  endclass

  // CQ DRIVER
  always @(posedge clk_host) begin
    host_cycle++;
    if (cq.valid && cq_ready) begin
      if (!rst_host_n) begin
        Tb::fail("request accepted in host reset");
      end
      if (first_accept_cycle < 0) begin
        first_accept_cycle = host_cycle;
      end
      drive_beat++;
      if (drive_beat == drive_item.beats) begin
        driving = 1'b0;
      end
    end
    if (driver_flush) begin
      driving = 1'b0;
      driver_flush = 1'b0;
    end
    if (!driving && req_q.size() != 0 && $urandom_range(99, 0) >= idle_pct) begin
      drive_item = req_q.pop_front();
      drive_beat = 0;
      driving = 1'b1;
    end
    cq <= driving ? Tb::make_beat(drive_item, drive_beat) : '0;
  end

  // CC MONITOR
  always @(posedge clk_host) begin
    if (rst_host_n && cc_stalled && (!cc.valid || cc != cc_prev)) begin
      Tb::fail("completion changed while stalled");
    end
    if (rst_host_n && cc.valid && cc_ready) begin
      if (exp_q.size() == 0) begin
        Tb::fail($sformatf("unexpected completion, tag 0x%0h", cc.hdr.tag));
      end else begin
        exp_cpl_t entry;
        entry = exp_q.pop_front();
        Tb::check(cc.sop && cc.eop, "completion is not a single beat");
        Tb::check(cc.hdr.tag == entry.tag && cc.hdr.requester_id == entry.requester_id, $sformatf(
                  "completion tag 0x%0h rid 0x%0h, expected tag 0x%0h rid 0x%0h",
                  cc.hdr.tag,
                  cc.hdr.requester_id,
                  entry.tag,
                  entry.requester_id
                  ));
        Tb::check(cc.hdr.status == entry.status, $sformatf(
                  "completion status %0d for tag 0x%0h, expected %0d",
                  cc.hdr.status,
                  entry.tag,
                  entry.status
                  ));
        Tb::check(cc.hdr.completer_id == COMPLETER_ID && !cc.hdr.poisoned,
                  "completion completer id");
        Tb::check(cc.hdr.byte_count == entry.byte_count && cc.hdr.lower_addr == entry.lower_addr,
                  $sformatf(
                  "completion byte count %0d lower addr 0x%0h, expected %0d 0x%0h",
                  cc.hdr.byte_count,
                  cc.hdr.lower_addr,
                  entry.byte_count,
                  entry.lower_addr
                  ));
        Tb::check(int'(cc.hdr.dwords) == entry.dwords && cc.dw_keep == 8'((1 << entry.dwords) - 1),
                  $sformatf(
                  "completion length %0d keep 0x%0h, expected %0d",
                  cc.hdr.dwords,
                  cc.dw_keep,
                  entry.dwords
                  ));
        if (entry.status == WT_CPL_SC) begin
          Tb::check(cc.data[255:64] == '0 && (entry.dwords == 2 || cc.data[63:32] == '0),
                    "completion data beyond its length");
          if (entry.check_data) begin
            Tb::check(cc.data[63:0] == entry.data, $sformatf(
                      "read data 0x%0h for tag 0x%0h, expected 0x%0h",
                      cc.data[63:0],
                      entry.tag,
                      entry.data
                      ));
          end
        end else begin
          ur_seen++;
        end
        results[entry.id] = cc.data[63:0];
        reads_done++;
      end
    end
    if (!rst_host_n && (cq_ready || cc.valid)) begin
      Tb::fail("cq_ready or cc.valid high in host reset");
    end
    if (rst_host_n && !cq_ready && cc.valid && !cc_ready) begin
      cq_blocked_cycles++;
    end
    cc_stalled = rst_host_n && cc.valid && !cc_ready;
    cc_prev = cc;
    cc_ready <= $urandom_range(99, 0) < cc_ready_pct;
  end

  // DMA REGISTER RESPONDER
  // A register file standing in for the DMA unit
  logic [63:0] dma_mem[int];
  int rsp_wait = 0;
  logic [63:0] rsp_data;
  int dma_accesses = 0;
  wt_reg_req_t dma_log[$];

  always @(posedge clk_host) begin
    reg_rsp <= '0;
    if (!rst_host_n) begin
      rsp_wait = 0;
      dma_mem.delete();
    end else begin
      if (rsp_wait > 0) begin
        rsp_wait--;
        if (rsp_wait == 0) begin
          reg_rsp <= '{valid: 1'b1, data: rsp_data};
        end
      end
      if (reg_req.valid) begin
        logic [63:0] old;
        dma_accesses++;
        dma_log.push_back(reg_req);
        Tb::check(rsp_wait == 0, "DMA register access before the previous answer");
        Tb::check(
            reg_req.addr[2:0] == 3'd0 && reg_req.be inside {8'h0f, 8'hf0, 8'hff} &&
                      reg_req.addr >= 14'h1000 && reg_req.addr < 14'h3000,
            $sformatf("DMA register access addr 0x%0h be 0x%0h", reg_req.addr, reg_req.be));
        old = dma_mem.exists(int'(reg_req.addr)) ? dma_mem[int'(reg_req.addr)] : '0;
        if (reg_req.write) begin
          for (int b = 0; b < 8; b++) begin
            if (reg_req.be[b]) old[8*b+:8] = reg_req.data[8*b+:8];
          end
          dma_mem[int'(reg_req.addr)] = old;
          rsp_data = {$urandom, $urandom};
        end else begin
          rsp_data = old;
        end
        // the answer is visible 1 to 4 cycles after the request
        rsp_wait = $urandom_range(3, 0);
        if (rsp_wait == 0) begin
          reg_rsp <= '{valid: 1'b1, data: rsp_data};
        end
      end
    end
  end

  // H2C0 DRIVER
  bit h2c_presenting = 1'b0;

  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      h2c_presenting = 1'b0;
      h2c_table <= '0;
    end else begin
      if (h2c_table.valid && h2c_table_ready) begin
        void'(h2c_q.pop_front());
        void'(h2c_last_q.pop_front());
        h2c_beats_sent++;
        h2c_presenting = 1'b0;
      end
      if (!h2c_presenting && h2c_q.size() != 0 && $urandom_range(99, 0) < h2c_valid_pct) begin
        h2c_presenting = 1'b1;
      end
      if (h2c_presenting) begin
        h2c_table <= '{
            valid: 1'b1,
            data: h2c_q[0],
            keep: 8'hff,
            last: h2c_last_q[0],
            user: 1'b0
        };
      end else begin
        h2c_table <= '0;
      end
    end
  end

  // C2H0 MONITOR
  logic [63:0] c2h_words[7];
  int c2h_beat = 0;

  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      c2h_beat = 0;
      if (c2h_event.valid) begin
        Tb::fail("C2H0 beat in host reset");
      end
    end else begin
      if (err_event) begin
        err_pulses++;
      end
      if (c2h_event.valid && c2h_event_ready) begin
        Tb::check(c2h_event.keep == 8'hff && !c2h_event.user && c2h_event.last == (c2h_beat == 7),
                  $sformatf(
                  "C2H0 beat %0d keep 0x%0h last %0d", c2h_beat, c2h_event.keep, c2h_event.last));
        if (c2h_beat < 7) begin
          c2h_words[c2h_beat] = c2h_event.data;
        end else begin
          Tb::check(c2h_event.data == '0, "C2H0 record word 7 not zero");
          Tb::check_event_record(c2h_words);
          c2h_event_records++;
        end
        c2h_beat = (c2h_beat + 1) % 8;
      end
    end
    c2h_event_ready <= $urandom_range(99, 0) < c2h_event_ready_pct;
  end

  // C2H1 MONITOR
  logic [63:0] cap_words[$];

  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      cap_words.delete();
      if (c2h_capture.valid) begin
        Tb::fail("C2H1 beat in host reset");
      end
    end else if (c2h_capture.valid && c2h_capture_ready) begin
      cap_beats++;
      Tb::check(
          c2h_capture.keep == 8'hff && (!c2h_capture.user || (cap_cut_mode && c2h_capture.last)),
          "C2H1 beat keep or user");
      cap_words.push_back(c2h_capture.data);
      if (cap_words.size() > CAPTURE_WORDS_MAX) begin
        Tb::fail("C2H1 record without last");
        cap_words.delete();
      end else if (c2h_capture.last && c2h_capture.user) begin
        // a cut record keeps the length of its header and ends in zero words
        Tb::check(
            cap_words.size() == int'(cap_words[0][13:9]) * 4 && c2h_capture.data == '0, $sformatf(
            "cut C2H1 record of %0d beats, header word 0x%0h", cap_words.size(), cap_words[0]));
        cap_cut_seen++;
        cap_words.delete();
      end else if (c2h_capture.last) begin
        Tb::check_capture_record(cap_words);
        cap_words.delete();
      end
    end
    c2h_capture_ready <= $urandom_range(99, 0) < c2h_capture_ready_pct;
  end

  // LINE UNIT MODELS
  always @(posedge clk) begin
    line_cycle++;
    busy_hist[3] = busy_hist[2];
    busy_hist[2] = busy_hist[1];
    busy_hist[1] = busy_hist[0];
    busy_hist[0] = busy;

    // what the unit ports carried at this edge
    if (rst_n) begin
      for (int s = 0; s < COUNT_SOURCES; s++) begin
        for (int c = 0; c < WT_COUNTERS; c++) begin
          count_total[c] += longint'(count[s][c]);
        end
      end
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        if (events[s].valid) begin
          sent_q[s].push_back(events[s].event_rec);
          events_sent++;
          if (!rst_host_n) begin
            events_in_host_reset++;
            in_reset_serial.push_back(events[s].event_rec.seq);
          end
        end
      end
      armed_model = armed_model | arm;
      if (kill_set) begin
        kill_model = 1'b1;
        kill_set_pulses++;
      end
      if (kill_clear) begin
        kill_model = 1'b0;
        kill_clear_pulses++;
      end
      if (armed_churn && $urandom_range(99, 0) < 10) begin
        armed_model[$urandom_range(WT_RULES-1, 0)] = 1'b0;
      end
    end else begin
      armed_model = '0;
      kill_model  = 1'b0;
    end

    // next values
    if (busy_hold != 0) begin
      busy_hold--;
    end else if (busy_mode == 1) begin
      busy_random = wt_busy_t'($urandom) & wt_busy_t'($urandom);
      busy_hold   = $urandom_range(40, 8);
    end

    // stories latch the active versions and report them busy a few cycles later
    while (stories.size() != 0 && stories[0].finish < line_cycle) begin
      void'(stories.pop_front());
    end
    if (rst_n && busy_mode == 3 && $urandom_range(99, 0) < story_pct) begin
      stories.push_back('{start: line_cycle,
                        finish: line_cycle + longint'($urandom_range(story_length, 5)), ver: ver
                        });
    end
    busy_story = '0;
    foreach (stories[i]) begin
      if (stories[i].start + STORY_BUSY_DELAY <= line_cycle) begin
        busy_story.image[stories[i].ver.image] = 1'b1;
        busy_story.map[stories[i].ver.map] = 1'b1;
        busy_story.rules[stories[i].ver.rules] = 1'b1;
        busy_story.tmpl[stories[i].ver.tmpl] = 1'b1;
      end
    end
    if (!rst_n) begin
      stories.delete();
    end

    // stories already started keep their versions busy after the mode changes
    busy <= !rst_n ? '0 : busy_story | ((busy_mode == 1) ? busy_random :
                                        (busy_mode == 2) ? busy_force : '0);
    for (int s = 0; s < COUNT_SOURCES; s++) begin
      for (int c = 0; c < WT_COUNTERS; c++) begin
        count[s][c] <= (rst_n && count_on && $urandom_range(99, 0) < count_pct) ?
            2'($urandom_range(3, 1)) : 2'd0;
      end
    end
    for (int s = 0; s < EVENT_SOURCES; s++) begin
      if (rst_n && event_on && $urandom_range(99, 0) < event_pct) begin
        events[s] <= '{valid: 1'b1, event_rec: Tb::make_event(s)};
      end else begin
        events[s] <= '0;
      end
    end

    if (rst_n && event_inject.size() != 0) begin
      events[0] <= '{valid: 1'b1, event_rec: event_inject.pop_front()};
    end

    // an event and a count presented in the first cycle after a line reset
    if (first_stimulus) begin
      events[0] <= '{valid: 1'b1, event_rec: Tb::make_event(0)};
      first_event_after_reset = event_serial - 1;
      count[0][WT_CNT_STORIES] <= 2'd3;
      first_stimulus = 1'b0;
    end
    armed <= armed_model;
    kill_active <= kill_model;
  end

  // LINE MONITOR
  always @(posedge clk) begin
    line_reset_cycles = rst_n ? 0 : line_reset_cycles + 1;
    if (!rst_n) begin
      if (line_reset_cycles > 1 && (twr.valid || ver != '0 || settings != '0 || rule_enable ||
                                    arm != '0 || kill_set || kill_clear)) begin
        Tb::fail("line outputs not at their reset values during line reset");
      end
      mon_ver = '0;
      mon_settings = '0;
      mon_enable = 1'b0;
    end else begin
      arm_seen = arm_seen | arm;
      if (twr.valid && alt_q.size() != 0 && alt_q[0].table_id == twr.table_id &&
          alt_q[0].addr == twr.addr && alt_q[0].data == twr.data) begin
        twr_seen++;
        void'(alt_q.pop_front());
        last_twr_cycle = line_cycle;
      end else if (twr.valid) begin
        twr_seen++;
        while (Tb::invisible_commit() ||
               (line_q.size() != 0 && line_q[0].optional &&
                !(!line_q[0].commit && line_q[0].table_id == twr.table_id &&
                  line_q[0].addr == twr.addr && line_q[0].data == twr.data))) begin
          void'(line_q.pop_front());
        end
        if (line_q.size() == 0) begin
          Tb::fail($sformatf("unexpected table write table %0d addr 0x%0h", twr.table_id, twr.addr
                   ));
        end else if (line_q[0].commit) begin
          Tb::fail($sformatf(
                   "table write table %0d addr 0x%0h overtook a commit", twr.table_id, twr.addr));
        end else begin
          Tb::check(
              line_q[0].table_id == twr.table_id && line_q[0].addr == twr.addr &&
                    line_q[0].data == twr.data,
              $sformatf(
              "table write %0d/0x%0h/0x%0h, expected %0d/0x%0h/0x%0h",
              twr.table_id,
              twr.addr,
              twr.data,
              line_q[0].table_id,
              line_q[0].addr,
              line_q[0].data
              ));
          void'(line_q.pop_front());
        end
        Tb::check(!Tb::shadow_busy(twr.table_id, busy_hist[2], mon_ver), $sformatf(
                  "table write to table %0d while its shadow version was busy", twr.table_id));
        foreach (stories[i]) begin
          if (stories[i].start < line_cycle && Tb::version_of(
                  twr.table_id, stories[i].ver
              ) != Tb::version_of(
                  twr.table_id, ver
              )) begin
            Tb::fail($sformatf(
                     "table write to table %0d, version in use by a story from cycle %0d",
                     twr.table_id,
                     stories[i].start
                     ));
          end
        end
        last_twr_cycle = line_cycle;
      end
      if (ver != mon_ver || settings != mon_settings || rule_enable != mon_enable) begin
        commits_seen++;
        while (Tb::invisible_commit()) begin
          void'(line_q.pop_front());
        end
        while (line_q.size() != 0 && line_q[0].optional && !line_q[0].commit) begin
          void'(line_q.pop_front());
        end
        if (line_q.size() == 0 || !line_q[0].commit) begin
          Tb::fail(
              $sformatf(
              "line state changed with %0d table writes still expected before it", line_q.size()));
        end else begin
          Tb::check(ver == line_q[0].ver && settings == line_q[0].settings && rule_enable,
                    $sformatf(
                    "commit applied ver 0x%0h enable %0d, expected ver 0x%0h",
                    ver,
                    rule_enable,
                    line_q[0].ver
                    ));
          void'(line_q.pop_front());
        end
        Tb::check(line_cycle - last_twr_cycle >= 2,
                  "versions flipped within two cycles of a write");
        mon_ver = ver;
        mon_settings = settings;
        mon_enable = rule_enable;
      end
    end
  end

  // CROSSING HALVES
  // Every flop of a crossing half moves at an edge of its own clock or in its own domain's
  // reset, never when the other domain's reset falls between two edges. The flops are read by
  // their RTL names, so the check is left out on a netlist.
`ifndef WT_CSR_NETLIST
  realtime host_edge_at = -1.0;
  realtime line_edge_at = -1.0;
  logic [63:0] host_half;
  logic [63:0] line_half;

  assign host_half = 64'({
    u_dut.line_up,
    u_dut.u_host.cross_up,
    u_dut.u_rec_fifo.write_up,
    u_dut.u_rec_fifo.write_bin,
    u_dut.u_rec_fifo.write_gray,
    u_dut.u_event_fifo.out_valid,
    u_dut.u_event_fifo.read_bin,
    u_dut.u_event_fifo.read_gray,
    u_dut.u_cmd.src_up,
    u_dut.u_cmd.request,
    u_dut.u_read.request,
    u_dut.u_reply.dst_valid,
    u_dut.u_reply.acknowledge
  });

  assign line_half = 64'({
    u_dut.host_up,
    u_dut.u_line.applied_toggle,
    u_dut.u_line.read_pending,
    u_dut.u_line.reply_valid,
    u_dut.u_rec_fifo.out_valid,
    u_dut.u_rec_fifo.read_bin,
    u_dut.u_rec_fifo.read_gray,
    u_dut.u_event_fifo.write_up,
    u_dut.u_event_fifo.write_bin,
    u_dut.u_event_fifo.write_gray,
    u_dut.u_cmd.dst_valid,
    u_dut.u_cmd.acknowledge,
    u_dut.u_read.dst_valid,
    u_dut.u_read.acknowledge,
    u_dut.u_reply.src_up,
    u_dut.u_reply.request
  });

  always @(posedge clk_host) begin
    host_edge_at = $realtime;
  end

  always @(posedge clk) begin
    line_edge_at = $realtime;
  end

  always @(host_half) begin
    if (rst_host_n && $realtime > 0 && $realtime != host_edge_at) begin
      Tb::fail($sformatf("host half of the crossings changed between host clock edges, 0x%0h",
                         host_half));
    end
  end

  always @(line_half) begin
    if (rst_n && $realtime > 0 && $realtime != line_edge_at) begin
      Tb::fail($sformatf("line half of the crossings changed between line clock edges, 0x%0h",
                         line_half));
    end
  end
`endif

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_host);
    $display("FAIL tb_wt_csr: watchdog expired after %0d host cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_wt_csr: watchdog");
  end

  // MAIN
  initial begin
    int seed;
    int operations;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "full";
    end
    if (!$value$plusargs("ops=%d", operations)) begin
      operations = 3000;
    end
    void'($urandom(seed));
    $display("tb_wt_csr: seed %0d, %0d random operations", seed, operations);

    // both resets fall after time zero, so every asynchronous reset sees an edge
    rst_host_n = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_host_n = 1'b0;
    rst_n = 1'b0;
    cq = '0;
    cc_ready = 1'b1;
    link = '0;
    link.requester_id = COMPLETER_ID;
    busy = '0;
    count = '0;
    events = '0;
    armed = '0;
    kill_active = 1'b0;
    kill_pin = 1'b0;
    h2c_table = '0;
    c2h_event_ready = 1'b0;
    c2h_capture_ready = 1'b0;
    for (int l = 0; l < 2; l++) begin
      story_drv[l] = '0;
      beat_drv[l] = '0;
      verdict_drv[l] = '0;
    end
    for (int c = 0; c < WT_COUNTERS; c++) begin
      count_total[c] = 0;
    end
    Tb::model_reset_host();
    m_held_known = 1'b1;
    m_applied = 0;
    m_line_ver = '0;
    m_line_settings = '0;
    arm_allowed = '0;

    if (mode == "event_wait") begin
      Tb::test_event_wait();
    end
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (6) @(negedge clk_host);
    // a request already waiting when the host reset ends
    void'(Tb::read_nb(WT_REG_ID, 8, 1'b1));
    Tb::host_release();
    Tb::host_idle();

    Tb::test_power_on();
    Tb::test_registers();
    Tb::test_bad_requests();
    Tb::test_kill_and_arm();
    Tb::test_commit_settings();
    Tb::test_commit_order();
    Tb::test_commit_guard();
    Tb::test_events_and_counters();
    Tb::test_dma_forward();
    Tb::test_h2c_records();
    Tb::test_event_dma();
    Tb::test_capture();
    Tb::test_backpressure();
    Tb::test_random(operations);
    Tb::test_host_reset();
    Tb::test_line_reset();
    Tb::test_random(operations / 3);
    Tb::test_capture_reset();

    Tb::host_idle();
    Tb::check(exp_q.size() == 0 && line_q.size() == 0, "expectations left at the end");
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_wt_csr (%0d checks, %0d reads, %0d table writes, %0d commits, seed %0d)",
               checks, reads_done, twr_seen, commits_seen, seed);
      $finish;
    end else begin
      $display("FAIL tb_wt_csr: %0d errors, first: %s", errors, first_error);
      $fatal(1, "tb_wt_csr failed");
    end
  end

endmodule
