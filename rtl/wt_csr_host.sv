// BAR0 completer and host-side registers of the control and status block.
module wt_csr_host
  import wt_pkg::*;
#(
    parameter type req_beat_t = wt_req_beat_t,
    parameter type cpl_beat_t = wt_cpl_beat_t,
    parameter type reg_req_t = wt_reg_req_t,
    parameter type reg_rsp_t = wt_reg_rsp_t,
    parameter type stream_t = wt_stream_t,
    parameter type event_t = wt_event_t,
    parameter type rec_t,
    parameter type cmd_t,
    parameter int unsigned BAR0_ADDR_W = 14,
    parameter int unsigned CPL_DEPTH = 4,
    parameter int unsigned REC_LEVEL_W = 7,
    parameter int unsigned EVENT_DEPTH = 256
) (
    input logic clk_host,
    input logic rst_host_n,
    input logic cross_rst_n,  // low while the crossings are down
    input logic line_up,      // line domain out of reset, synchronized

    // COMPLETER
    input  req_beat_t cq,
    output logic      cq_ready,
    output cpl_beat_t cc,
    input  logic      cc_ready,
    input  wt_link_t  link,

    // DMA REGISTERS
    output reg_req_t reg_req,
    input  reg_rsp_t reg_rsp,

    // DMA CHANNELS
    input  stream_t h2c,        // H2C0 table-write records
    output logic    h2c_ready,
    output stream_t c2h,        // C2H0 event records
    input  logic    c2h_ready,
    output logic    err_event,
    output logic    capture,    // CONTROL.CAPTURE

    // LOADER RECORDS
    output logic                   rec_push,
    output rec_t                   rec_data,
    input  logic [REC_LEVEL_W-1:0] rec_free,

    // COMMANDS
    output logic cmd_valid,
    output cmd_t cmd_data,
    input  logic cmd_ready,

    // LINE REGISTER READS
    output logic        read_valid,
    output logic [15:0] read_offset,
    input  logic        read_ready,
    input  logic        reply_valid,
    input  logic [63:0] reply_data,

    // EVENTS FROM THE CROSSING
    input  logic   event_valid,
    input  event_t event_data,
    output logic   event_take,

    // SYNCHRONIZED LINE STATUS
    input logic applied_toggle,
    input logic rules_enabled,
    input logic kill_pin
);

  // Registers beyond the package map
  localparam logic [15:0] REG_EVENT_STATUS = 16'h0500;
  localparam logic [15:0] REG_EVENT_DATA = 16'h0508;
  localparam int unsigned EVENT_WORDS = 7;
  localparam logic [15:0] REG_EVENT_POP = REG_EVENT_DATA + 16'((EVENT_WORDS - 1) * 8);
  localparam logic [15:0] REG_DMA_END = 16'h3000;
  localparam int unsigned ARM_WORDS = WT_RULES / 64;
  localparam int unsigned COUNTER_SLOTS = 64;
  localparam int unsigned LINE_COUNTERS = int'(WT_CNT_TRESET);
  localparam int unsigned FILTER_W = $bits(wt_filter_t);
  localparam int unsigned COMMIT_W = $bits(wt_commit_t);
  localparam int unsigned CPL_PTR_W = $clog2(CPL_DEPTH);
  localparam int unsigned CPL_COUNT_W = CPL_PTR_W + 1;
  localparam logic [REC_LEVEL_W-1:0] REC_MARGIN = REC_LEVEL_W'(2);
  localparam int unsigned EVENT_LEVEL_W = $clog2(EVENT_DEPTH) + 1;
  localparam int unsigned DMA_ANSWER_CYCLES = 4;

  // STATUS bits
  localparam int unsigned ST_LINE_READY = 0;
  localparam int unsigned ST_RULES_ENABLED = 1;
  localparam int unsigned ST_COMMIT_PENDING = 2;
  localparam int unsigned ST_COMMIT_OVERRUN = 3;
  localparam int unsigned ST_BAD_ACCESS = 4;

  // CONTROL, KILL and LOADER bits
  localparam int unsigned CONTROL_EVENT_DMA = 0;
  localparam int unsigned CONTROL_CAPTURE = 1;
  localparam int unsigned KILL_SET = 0;
  localparam int unsigned KILL_CLEAR = 1;
  localparam int unsigned KILL_PIN = 2;
  localparam int unsigned LOADER_RESUME = 1;

  typedef struct packed {
    wt_cpl_status_e status;
    logic [12:0] byte_count;
    logic [6:0] lower_addr;
    logic [1:0] dwords;
    logic [15:0] requester_id;
    logic [7:0] tag;
    logic [63:0] data;
  } cpl_entry_t;

  function automatic logic [63:0] merge(input logic [63:0] old, input logic [63:0] value,
                                        input logic [1:0] lane);
    return {lane[1] ? value[63:32] : old[63:32], lane[0] ? value[31:0] : old[31:0]};
  endfunction

  function automatic logic in_region(input logic [15:0] address, input logic [15:0] base,
                                     input int unsigned words);
    return address >= base && address < base + 16'(words * 8);
  endfunction

  // Fields the completer has no use for
  logic unused_inputs;

  assign unused_inputs = ^{cq.eop, cq.dw_keep, cq.data[255:64], link.link_up, link.max_payload,
                           link.max_read, link.bus_master, link.msix_enable, link.msix_mask};

  // ACCEPT
  logic running;
  logic accept;
  logic execute;
  logic a_valid;
  wt_req_hdr_t a_hdr;
  logic [63:0] a_data;
  logic a_commit;
  logic a_line_read;
  logic a_dma;
  logic seq_active;
  logic held;
  logic h2c_commit;
  logic [CPL_COUNT_W-1:0] cpl_reserved;

  // A line register read or a DMA register access holds the port until its answer, so requests
  // stay in order.
  assign cq_ready = running && (cpl_reserved < CPL_COUNT_W'(CPL_DEPTH)) && !seq_active &&
      !h2c_commit && !(a_valid && (a_commit || a_line_read || a_dma)) &&
      (held || rec_free >= REC_MARGIN);
  assign accept = cq.valid && cq_ready;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      running <= 1'b0;
      a_valid <= 1'b0;
      a_hdr   <= '0;
      a_data  <= '0;
    end else begin
      running <= 1'b1;
      if (!a_valid || execute) begin
        a_valid <= accept && cq.sop;
        if (accept && cq.sop) begin
          a_hdr  <= cq.hdr;
          a_data <= cq.data[63:0];
        end
      end
    end
  end

  // DECODE
  logic is_read;
  logic is_write;
  logic one_dword;
  logic two_dwords;
  logic good;
  logic [15:0] offset;
  logic [1:0] lanes;
  logic [63:0] wdata;
  logic write_ok;
  logic read_any;
  logic read_ok;
  logic bad_write;
  logic line_register;
  logic dma_register;

  assign is_read = a_hdr.kind == WT_TLP_MRD;
  assign is_write = a_hdr.kind == WT_TLP_MWR;
  assign one_dword = a_hdr.dwords == 11'd1 && a_hdr.first_be == 4'hf && a_hdr.last_be == 4'h0 &&
      a_hdr.addr[1:0] == 2'b00;
  assign two_dwords = a_hdr.dwords == 11'd2 && a_hdr.first_be == 4'hf && a_hdr.last_be == 4'hf &&
      a_hdr.addr[2:0] == 3'b000;
  assign good = a_hdr.bar == 3'd0 && !a_hdr.poisoned && (one_dword || two_dwords);
  assign offset = 16'({a_hdr.addr[BAR0_ADDR_W-1:3], 3'b000});
  assign lanes = two_dwords ? 2'b11 : (a_hdr.addr[2] ? 2'b10 : 2'b01);
  assign wdata = two_dwords ? a_data : {a_data[31:0], a_data[31:0]};
  assign line_register = offset == WT_REG_ACTIVE || offset == WT_REG_COMMIT_COUNT ||
      offset == WT_REG_KILL || in_region(
      offset, WT_REG_ARM, ARM_WORDS
  ) || in_region(
      offset, WT_REG_COUNTER, LINE_COUNTERS
  );
  assign dma_register = offset >= WT_REG_DMA && offset < REG_DMA_END;
  assign a_line_read = a_valid && is_read && good && line_register;
  assign a_dma = a_valid && (is_read || is_write) && good && dma_register;
  assign write_ok = execute && is_write && good;
  assign read_any = execute && is_read;
  assign read_ok = read_any && good;
  assign bad_write = execute && is_write && !good;

  // Write strobes
  logic write_control;
  logic write_order_id;
  logic write_caps;
  logic write_filter;
  logic write_tw_addr;
  logic write_tw_data;
  logic write_commit;
  logic write_status;
  logic write_kill;
  logic write_loader;
  logic write_arm;
  logic tw_issue;

  assign write_control = write_ok && offset == WT_REG_CONTROL && lanes[0];
  assign write_order_id = write_ok && offset == WT_REG_ORDER_ID;
  assign write_caps = write_ok && offset == WT_REG_CAPS && lanes[0];
  assign write_filter = write_ok && in_region(offset, WT_REG_FILTER, WT_FILTERS);
  assign write_tw_addr = write_ok && offset == WT_REG_TW_ADDR;
  assign write_tw_data = write_ok && offset == WT_REG_TW_DATA;
  assign write_commit = write_ok && offset == WT_REG_COMMIT && lanes[0];
  assign write_status = write_ok && offset == WT_REG_STATUS && lanes[0];
  assign write_kill = write_ok && offset == WT_REG_KILL && lanes[0];
  assign write_loader = write_ok && offset == WT_REG_LOADER && lanes[0];
  assign write_arm = write_ok && in_region(offset, WT_REG_ARM, ARM_WORDS);
  assign tw_issue = write_tw_data && lanes[1];

  // SHADOW REGISTERS
  logic [1:0] control;
  logic [63:0] order_id_base;
  logic [7:0] story_cap;
  logic [15:0] second_cap;
  wt_filter_t [WT_FILTERS-1:0] filter;
  wt_table_e tw_table;
  logic [15:0] tw_addr;
  logic [31:0] tw_low;
  wt_commit_t commit_written;
  logic [63:0] tw_record_data;
  logic [63:0] caps_word;

  assign caps_word = {32'd0, second_cap, 8'd0, story_cap};
  assign tw_record_data = {wdata[63:32], lanes[0] ? wdata[31:0] : tw_low};
  assign capture = control[CONTROL_CAPTURE];

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      control <= '0;
      order_id_base <= '0;
      story_cap <= '0;
      second_cap <= '0;
      filter <= '0;
      tw_table <= WT_TBL_MAP;
      tw_addr <= '0;
      tw_low <= '0;
      commit_written <= '0;
    end else begin
      if (write_control) begin
        control <= wdata[1:0];
      end
      if (write_order_id) begin
        order_id_base <= merge(order_id_base, wdata, lanes);
      end
      if (write_caps) begin
        story_cap  <= wdata[7:0];
        second_cap <= wdata[31:16];
      end
      if (write_filter) begin
        filter[offset[6:3]] <= FILTER_W'(merge(64'(filter[offset[6:3]]), wdata, lanes));
      end
      if (write_tw_addr) begin
        {tw_table, tw_addr} <= 20'(merge({44'd0, tw_table, tw_addr}, wdata, lanes));
      end else if (tw_issue) begin
        tw_addr <= tw_addr + 16'd1;
      end
      if (write_tw_data && lanes == 2'b01) begin
        tw_low <= wdata[31:0];
      end
      if (write_commit) begin
        commit_written <= wt_commit_t'(wdata[COMMIT_W-1:0]);
      end
    end
  end

  // TABLE RECORDS AND COMMITS
  logic bar_commit;
  wt_commit_t bar_commit_value;
  logic pending;
  logic commit_overrun;
  logic [31:0] discarded;

  assign bar_commit = write_commit || (tw_issue && tw_table == WT_TBL_COMMIT);
  assign bar_commit_value = write_commit ? wt_commit_t'(wdata[COMMIT_W-1:0]) :
      wt_commit_t'(tw_record_data[COMMIT_W-1:0]);
  assign a_commit = a_valid && is_write && good && ((offset == WT_REG_COMMIT && !a_hdr.addr[2]) ||
                                                    (offset == WT_REG_TW_DATA && lanes[1] &&
                                                     tw_table == WT_TBL_COMMIT));

  wt_csr_loader #(
      .rec_t(rec_t),
      .stream_t(stream_t),
      .REC_LEVEL_W(REC_LEVEL_W)
  ) u_loader (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .cross_rst_n(cross_rst_n),
      .line_up(line_up),
      .bar_busy(a_valid && is_write),
      .bar_table(tw_issue),
      .bar_table_id(tw_table),
      .bar_addr(tw_addr),
      .bar_data(tw_record_data),
      .bar_commit(bar_commit),
      .bar_commit_value(bar_commit_value),
      .resume(write_loader && wdata[LOADER_RESUME]),
      .filter(filter),
      .order_id_base(order_id_base),
      .caps_word(caps_word),
      .h2c(h2c),
      .h2c_ready(h2c_ready),
      .rec_push(rec_push),
      .rec_data(rec_data),
      .rec_free(rec_free),
      .applied_toggle(applied_toggle),
      .held(held),
      .pending(pending),
      .seq_active(seq_active),
      .h2c_commit(h2c_commit),
      .commit_overrun(commit_overrun),
      .discarded(discarded)
  );

  // STATUS FLAGS
  logic overrun_flag;
  logic bad_access_flag;
  logic line_up_q;
  logic line_came_up;
  logic [63:0] line_resets;
  logic [15:0] completer_id;

  assign line_came_up = line_up && !line_up_q;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      overrun_flag <= 1'b0;
      bad_access_flag <= 1'b0;
      line_up_q <= 1'b1;
      line_resets <= '0;
      completer_id <= '0;
    end else begin
      if (commit_overrun) begin
        overrun_flag <= 1'b1;
      end else if (write_status && wdata[ST_COMMIT_OVERRUN]) begin
        overrun_flag <= 1'b0;
      end
      if (bad_write) begin
        bad_access_flag <= 1'b1;
      end else if (write_status && wdata[ST_BAD_ACCESS]) begin
        bad_access_flag <= 1'b0;
      end
      line_up_q <= line_up;
      if (line_came_up) begin
        line_resets <= line_resets + 64'd1;
      end
      completer_id <= link.requester_id;
    end
  end

  // COMMANDS
  logic kill_set_pending;
  logic kill_clear_pending;
  logic [WT_RULES-1:0] arm_pending;
  logic [WT_RULES-1:0] arm_write;
  logic kill_set_write;
  logic kill_clear_write;
  logic cmd_sent;

  always_comb begin
    arm_write = '0;
    if (write_arm) begin
      arm_write[{
        offset[4:3], 6'd0
      }+:64] = {
        lanes[1] ? wdata[63:32] : 32'd0, lanes[0] ? wdata[31:0] : 32'd0
      };
    end
  end

  // Set and clear in one write leave kill active, so only the set is sent.
  assign kill_set_write = write_kill && wdata[KILL_SET];
  assign kill_clear_write = write_kill && wdata[KILL_CLEAR] && !wdata[KILL_SET];
  assign cmd_valid = kill_set_pending || kill_clear_pending || arm_pending != '0;
  assign cmd_sent = cmd_valid && cmd_ready;

  always_comb begin
    cmd_data = '0;
    cmd_data.kill_set = kill_set_pending;
    cmd_data.kill_clear = kill_clear_pending;
    cmd_data.arm = arm_pending;
  end

  // Commands wait while the crossings come up and are dropped while the line domain is in reset.
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      kill_set_pending <= 1'b0;
      kill_clear_pending <= 1'b0;
      arm_pending <= '0;
    end else if (!line_up) begin
      kill_set_pending <= 1'b0;
      kill_clear_pending <= 1'b0;
      arm_pending <= '0;
    end else begin
      arm_pending <= (cmd_sent ? '0 : arm_pending) | arm_write;
      if (kill_set_write || kill_clear_write) begin
        kill_set_pending   <= kill_set_write;
        kill_clear_pending <= kill_clear_write;
      end else if (cmd_sent) begin
        kill_set_pending   <= 1'b0;
        kill_clear_pending <= 1'b0;
      end
    end
  end

  // LINE REGISTER READS
  // While the line domain is in reset the read completes at once with the reset value zero. A
  // read that finds the crossings still coming up after a reset waits for them.
  logic cross_up;
  logic read_sent;
  logic line_done;
  logic [63:0] line_value;

  assign read_valid  = a_line_read && !read_sent && cross_up;
  assign read_offset = offset;
  assign line_done   = read_sent ? (reply_valid || !cross_up) : (!cross_up && !line_up);
  assign line_value  = (read_sent && reply_valid) ? reply_data : '0;

  always_ff @(posedge clk_host or negedge cross_rst_n) begin
    if (!cross_rst_n) begin
      cross_up <= 1'b0;
    end else begin
      cross_up <= 1'b1;
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      read_sent <= 1'b0;
    end else if (execute) begin
      read_sent <= 1'b0;
    end else if (read_valid && read_ready) begin
      read_sent <= 1'b1;
    end
  end

  // DMA REGISTER ACCESS
  // The request leaves from a register and the answer is registered, so no path runs from the
  // DMA unit back to it within a cycle.
  logic dma_sent;
  logic dma_done;
  logic [63:0] dma_value;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      reg_req   <= '0;
      dma_sent  <= 1'b0;
      dma_done  <= 1'b0;
      dma_value <= '0;
    end else begin
      reg_req.valid <= a_dma && !dma_sent;
      if (a_dma && !dma_sent) begin
        reg_req.write <= is_write;
        reg_req.addr  <= offset[WT_DMA_REG_W-1:0];
        reg_req.be    <= {{4{lanes[1]}}, {4{lanes[0]}}};
        reg_req.data  <= wdata;
      end
      if (execute) begin
        dma_sent <= 1'b0;
        dma_done <= 1'b0;
      end else begin
        if (a_dma && !dma_sent) begin
          dma_sent <= 1'b1;
        end
        if (reg_rsp.valid && dma_sent) begin
          dma_done  <= 1'b1;
          dma_value <= reg_rsp.data;
        end
      end
    end
  end

  assign execute = a_valid && (a_line_read ? line_done : (!a_dma || dma_done));

  // EVENTS
  logic [EVENT_LEVEL_W-1:0] event_level;
  logic [63:0] event_word;
  logic window_pop;

  // A read covering the upper half of the last event word pops the record
  assign window_pop = read_ok && offset == REG_EVENT_POP && lanes[1];

  wt_csr_events #(
      .event_t(event_t),
      .stream_t(stream_t),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .event_dma(control[CONTROL_EVENT_DMA]),
      .line_came_up(line_came_up),
      .event_valid(event_valid),
      .event_data(event_data),
      .event_take(event_take),
      .window_index(3'((offset - REG_EVENT_DATA) >> 3)),
      .window_word(event_word),
      .window_pop(window_pop),
      .level(event_level),
      .c2h(c2h),
      .c2h_ready(c2h_ready),
      .err_event(err_event)
  );

  // READ MUX
  logic [63:0] status_word;
  logic [63:0] kill_word;
  logic [63:0] loader_word;
  logic [63:0] read_word;
  logic [63:0] read_data;

  always_comb begin
    status_word = '0;
    status_word[ST_LINE_READY] = line_up;
    status_word[ST_RULES_ENABLED] = rules_enabled;
    status_word[ST_COMMIT_PENDING] = pending;
    status_word[ST_COMMIT_OVERRUN] = overrun_flag;
    status_word[ST_BAD_ACCESS] = bad_access_flag;
    kill_word = '0;
    kill_word[KILL_SET] = line_value[0];
    kill_word[KILL_PIN] = kill_pin;
  end

  assign loader_word = {discarded, 31'd0, held};

  always_comb begin
    read_word = '0;
    if (dma_register) begin
      read_word = dma_value;
    end else if (in_region(offset, WT_REG_COUNTER, COUNTER_SLOTS)) begin
      if (offset[8:3] < 6'(LINE_COUNTERS)) begin
        read_word = line_value;
      end else if (offset[8:3] == 6'(WT_CNT_TRESET)) begin
        read_word = line_resets;
      end
    end else if (in_region(offset, WT_REG_FILTER, WT_FILTERS)) begin
      read_word = 64'(filter[offset[6:3]]);
    end else if (in_region(offset, WT_REG_ARM, ARM_WORDS)) begin
      read_word = line_value;
    end else if (in_region(offset, REG_EVENT_DATA, EVENT_WORDS)) begin
      read_word = event_word;
    end else begin
      case (offset)
        WT_REG_ID: read_word = WT_ID_VALUE;
        WT_REG_CONTROL: read_word = 64'(control);
        WT_REG_STATUS: read_word = status_word;
        WT_REG_COMMIT: read_word = 64'(commit_written);
        WT_REG_COMMIT_COUNT: read_word = line_value;
        WT_REG_ACTIVE: read_word = line_value;
        WT_REG_ORDER_ID: read_word = order_id_base;
        WT_REG_CAPS: read_word = caps_word;
        WT_REG_KILL: read_word = kill_word;
        WT_REG_LOADER: read_word = loader_word;
        WT_REG_TW_ADDR: read_word = {44'd0, tw_table, tw_addr};
        REG_EVENT_STATUS: read_word = 64'(event_level);
        default: read_word = '0;
      endcase
    end
  end

  assign read_data = two_dwords ? read_word : (a_hdr.addr[2] ? {32'd0, read_word[63:32]} :
                                               {32'd0, read_word[31:0]});

  // COMPLETIONS
  cpl_entry_t cpl_entry;
  cpl_entry_t cpl_queue[CPL_DEPTH];
  logic [CPL_PTR_W-1:0] cpl_write_ptr;
  logic [CPL_PTR_W-1:0] cpl_read_ptr;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic cpl_taken;
  cpl_entry_t cpl_head;

  always_comb begin
    cpl_entry = '0;
    cpl_entry.requester_id = a_hdr.requester_id;
    cpl_entry.tag = a_hdr.tag;
    cpl_entry.lower_addr = a_hdr.addr[6:0];
    if (good) begin
      cpl_entry.status = WT_CPL_SC;
      cpl_entry.dwords = two_dwords ? 2'd2 : 2'd1;
      cpl_entry.byte_count = two_dwords ? 13'd8 : 13'd4;
      cpl_entry.data = read_data;
    end else begin
      cpl_entry.status = WT_CPL_UR;
      cpl_entry.dwords = 2'd0;
      cpl_entry.byte_count = {a_hdr.dwords, 2'b00};
    end
  end

  assign cpl_head  = cpl_queue[cpl_read_ptr];
  assign cpl_taken = cc.valid && cc_ready;

  always_comb begin
    cc = '0;
    cc.valid = cpl_count != '0;
    cc.sop = 1'b1;
    cc.eop = 1'b1;
    cc.dw_keep = (cpl_head.dwords == 2'd2) ? 8'h03 : ((cpl_head.dwords == 2'd1) ? 8'h01 : 8'h00);
    cc.data = 256'(cpl_head.data);
    cc.hdr.status = cpl_head.status;
    cc.hdr.byte_count = cpl_head.byte_count;
    cc.hdr.lower_addr = cpl_head.lower_addr;
    cc.hdr.dwords = 11'(cpl_head.dwords);
    cc.hdr.requester_id = cpl_head.requester_id;
    cc.hdr.completer_id = completer_id;
    cc.hdr.tag = cpl_head.tag;
    cc.hdr.poisoned = 1'b0;
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      cpl_write_ptr <= '0;
      cpl_read_ptr  <= '0;
      cpl_count     <= '0;
      cpl_reserved  <= '0;
    end else begin
      if (read_any) begin
        cpl_write_ptr <= cpl_write_ptr + 1'b1;
      end
      if (cpl_taken) begin
        cpl_read_ptr <= cpl_read_ptr + 1'b1;
      end
      cpl_count <= cpl_count + CPL_COUNT_W'(read_any) - CPL_COUNT_W'(cpl_taken);
      cpl_reserved <= cpl_reserved + CPL_COUNT_W'(accept && cq.sop && cq.hdr.kind == WT_TLP_MRD) -
          CPL_COUNT_W'(cpl_taken);
    end
  end

  always_ff @(posedge clk_host) begin
    if (read_any) begin
      cpl_queue[cpl_write_ptr] <= cpl_entry;
    end
  end

  // ASSERTIONS
  if (CPL_DEPTH != (1 << CPL_PTR_W)) begin : g_cpl_depth_check
    $error("wt_csr_host: CPL_DEPTH must be a power of two");
  end

  a_cpl_room :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) read_any |-> cpl_count <
                                                                                CPL_COUNT_W'(
      CPL_DEPTH
  ))
  else $error("wt_csr_host: completion queue overflow");

  a_cpl_only_for_requests :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) cc.valid |-> cpl_reserved != '0)
  else $error("wt_csr_host: completion without a pending read");

  a_cpl_matches_reads :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) cpl_count <= cpl_reserved)
  else $error("wt_csr_host: more completions queued than reads accepted");

  a_ur_for_bad_read :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) read_any && !good |=>
                   cpl_queue[$past(
      cpl_write_ptr
  )].status == WT_CPL_UR && cpl_queue[$past(
      cpl_write_ptr
  )].dwords == 2'd0)
  else $error("wt_csr_host: unsupported read did not complete with UR");

  a_sc_for_good_read :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) read_ok |=> cpl_queue[$past(
      cpl_write_ptr
  )].status == WT_CPL_SC)
  else $error("wt_csr_host: supported read did not complete successfully");

  a_cc_stable :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) cc.valid && !cc_ready |=>
                   cc.valid && $stable(
      cc.hdr.tag
  ) && $stable(
      cc.data
  ))
  else $error("wt_csr_host: completion changed under backpressure");

  a_line_read_single :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) read_sent |-> !read_valid)
  else $error("wt_csr_host: second line read launched before the reply");

  a_dma_pulse :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) reg_req.valid |=> !reg_req.valid)
  else $error("wt_csr_host: DMA register request longer than one cycle");

  a_dma_answered :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) reg_req.valid |-> ##[0:
      DMA_ANSWER_CYCLES
  ] reg_rsp.valid)
  else $error("wt_csr_host: DMA register access not answered in time");

  a_dma_no_stray_answer :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) reg_rsp.valid |-> dma_sent &&
                   !dma_done)
  else $error("wt_csr_host: DMA register answer without a request");

  a_dma_be :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) reg_req.valid |->
                   reg_req.be inside {8'h0f, 8'hf0, 8'hff})
  else $error("wt_csr_host: DMA register access with a bad byte mask");

endmodule
