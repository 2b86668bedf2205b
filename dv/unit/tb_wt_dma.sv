// Unit testbench of wt_dma against a PCIe controller and host memory model.
module tb_wt_dma;
  import wt_pkg::*;

  localparam realtime HALF = 2.0ns;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam int unsigned CHANS = WT_DMA_CHANS;
  localparam int unsigned VECTORS = WT_DMA_VECTORS;
  localparam int unsigned TAGS = WT_DMA_TAGS;
  localparam logic [15:0] REQUESTER_ID = 16'h0a40;
  localparam logic [15:0] COMPLETER_ID = 16'h0100;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam int unsigned STOP_SLACK = 24;  // register write or error to the last grant
  localparam int unsigned MASK_SLACK = 24;  // mask write to the last message
  localparam int unsigned GRANT_SLACK = 16;  // grant to the request on RQ

  // REGISTER MAP
  localparam int unsigned REG_CHAN = 'h1000;
  localparam int unsigned REG_STRIDE = 'h40;
  localparam int unsigned R_RING_BASE = 'h00;
  localparam int unsigned R_RING_SIZE = 'h08;
  localparam int unsigned R_TAIL = 'h10;
  localparam int unsigned R_HEAD = 'h18;
  localparam int unsigned R_CONTROL = 'h20;
  localparam int unsigned R_STATUS = 'h28;
  localparam int unsigned R_WB_ADDR = 'h30;
  localparam int unsigned R_IRQ = 'h38;
  localparam int unsigned REG_TIMEOUT = 'h1200;
  localparam int unsigned REG_QUARANTINE = 'h1208;
  localparam int unsigned REG_TICK = 'h1210;
  localparam int unsigned REG_QUOTA = 'h1218;
  localparam int unsigned REG_ERR_IRQ = 'h1220;
  localparam int unsigned REG_TAGS = 'h1228;
  localparam int unsigned REG_CPL_DROPPED = 'h1230;
  localparam int unsigned REG_TIMEOUTS = 'h1238;
  localparam int unsigned REG_POISONED = 'h1240;
  localparam int unsigned REG_MSIX = 'h2000;
  localparam int unsigned REG_PBA = 'h2800;

  localparam logic [63:0] CTL_RUN = 64'h1;
  localparam logic [63:0] CTL_ABORT = 64'h2;
  localparam logic [63:0] CTL_IRQ_EN = 64'h4;
  localparam logic [63:0] CTL_WB_EN = 64'h8;
  localparam logic [63:0] CTL_CLEAR = 64'h10;

  localparam int ST_IDLE = 0;
  localparam int ST_RUNNING = 1;
  localparam int ST_DRAINING = 2;
  localparam int ST_HALTED = 3;

  // read outcomes seen from the host
  localparam int HOW_LIVE = 0;
  localparam int HOW_DONE = 1;
  localparam int HOW_POISONED = 2;
  localparam int HOW_STATUS = 3;  // UR or CA
  localparam int HOW_MALFORMED = 4;
  localparam int HOW_TIMEOUT = 5;

  // part kinds
  localparam int PART_SC = 0;
  localparam int PART_POISON = 1;
  localparam int PART_UR = 2;
  localparam int PART_CA = 3;
  localparam int PART_MALFORMED = 4;

  // CLOCK AND DEVICE UNDER TEST
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HALF) clk = !clk;
  end

  wt_req_beat_t rq;
  logic rq_ready;
  wt_cpl_beat_t rc;
  logic rc_ready;
  wt_credit_t credit;
  wt_link_t link;
  wt_reg_req_t reg_req;
  wt_reg_rsp_t reg_rsp;
  // Channel 0 of each direction is an 8-byte port and uses the low bytes and keep bits here.
  wt_fifo_t [3:0] h2c;
  logic [3:0] h2c_ready;
  wt_fifo_t [3:0] c2h;
  logic [3:0] c2h_ready;
  logic err_event;
  wt_stream_t h2c_table;
  wt_stream_t c2h_event;
  wt_stream_t c2h_capture;

  always_comb begin
    h2c[0] = '0;
    h2c[0].valid = h2c_table.valid;
    h2c[0].data[63:0] = h2c_table.data;
    h2c[0].keep[7:0] = h2c_table.keep;
    h2c[0].last = h2c_table.last;
    h2c[0].user = h2c_table.user;
    c2h_event = '{valid: c2h[0].valid, data: c2h[0].data[63:0], keep: c2h[0].keep[7:0], last: c2h[0].last,
                  user: c2h[0].user};
    c2h_capture = '{valid: c2h[1].valid, data: c2h[1].data[63:0], keep: c2h[1].keep[7:0], last: c2h[1].last,
                    user: c2h[1].user};
  end

  wt_dma u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq(rq),
      .rq_ready(rq_ready),
      .rc(rc),
      .rc_ready(rc_ready),
      .credit(credit),
      .link(link),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .h2c_table(h2c_table),
      .h2c_table_ready(h2c_ready[0]),
      .h2c(h2c[3:1]),
      .h2c_ready(h2c_ready[3:1]),
      .c2h_event(c2h_event),
      .c2h_event_ready(c2h_ready[0]),
      .c2h_capture(c2h_capture),
      .c2h_capture_ready(c2h_ready[1]),
      .c2h(c2h[3:2]),
      .c2h_ready(c2h_ready[3:2]),
      .err_event(err_event)
  );

  // RESULTS
  int errors = 0;
  int checks = 0;
  string first_error = "";
  longint cycle = 0;
  string phase = "start";
  bit trace = 1'b0;
  int phase_errors = 0;
  int phase_shown = 0;

  // HOST MEMORY
  // Bytes never written read as a hash of their address, so buffers need no fill.
  byte unsigned mem[longint unsigned];

  // CONTROLLER SETTINGS
  int rq_ready_pct = 100;
  int rc_valid_pct = 100;
  int rc_gap_pct = 0;  // gaps inside a completion
  int latency = 250;  // cycles, 1 us
  int desc_latency = 250;
  int jitter = 0;
  int part_gap = 0;
  bit split256 = 1'b0;  // split at 256-byte boundaries only
  bit reorder = 1'b0;
  int credit_delay = 40;
  int ph_max = 32;
  int pd_max = 512;
  int nph_max = 32;
  bit credit_freeze = 1'b0;
  bit [CHANS-1:0] hold_data = '0;  // data reads of these channels wait for the test
  bit [CHANS-1:0] err_chans = '0;
  int drop_pct = 0;
  int poison_pct = 0;
  int ur_pct = 0;
  int ca_pct = 0;

  // mirrors of the engine settings
  int timeout_us = 50;
  int quarantine = 4;
  int tick = 250;

  // SINKS AND SOURCES
  int h2c_ready_pct = 100;
  int c2h_valid_pct = 100;
  bit [3:0] c2h_on = '0;
  int c2h_budget[4];  // records or packets still to send, -1 without end
  int pkt_max = 600;
  int pkt_min = 1;
  int c2h_bad_in[4] = '{default: 0};  // a beat with a hole in keep comes after this many beats
  bit [3:0] c2h_bad_taken = '0;

  // MONITOR COUNTS
  longint h2c_bytes[4];
  longint c2h_bytes[4];  // written into buffers
  longint rd_tlps = 0;
  longint wr_tlps = 0;
  longint cpl_sent = 0;
  int wr_big = 0;  // C2H data writes of 512 bytes
  int wr_small = 0;  // and of 128 bytes

  // READS AND THEIR COMPLETIONS
  typedef struct {
    logic [7:0] tag;
    longint unsigned addr;
    int bytes;
    int chan;
    bit desc;
    longint issue;
    longint tmo_lo;  // earliest cycle of its timeout
    longint tmo_hi;  // latest cycle of its timeout
    longint free_at;  // earliest reissue of its index after a timeout
    longint quarantine;  // cycles of the quarantine after a malformed completion
    int next_seq;
    int parts;
    int sent;
    bit err;
    bit retired;
    int how;
    longint retired_at;
    bit amb;
  } rd_t;

  typedef struct {
    int id;  // read, or -1 for a free-standing completion
    int seq;
    int kind;
    logic [7:0] tag;
    longint unsigned addr;  // address of the first byte
    int len;
    int byte_count;
    longint release_at;
    byte unsigned xor_mask;  // corrupts the data of a part that must never be delivered
  } part_t;

  rd_t rd[int];
  int rd_next = 0;
  part_t parts[$];
  int idx_read[TAGS];
  int idx_issues[TAGS];
  int chan_reads[CHANS][$];
  longint stop_at[CHANS];  // channel may issue nothing after this cycle
  bit [CHANS-1:0] broken = '0;  // error or abort, its stream may end early
  int exp_timeouts = 0;
  int exp_dropped = 0;
  int exp_poisoned = 0;
  int amb_reads = 0;

  // completion driver
  bit rc_active = 1'b0;
  part_t rc_part;
  int rc_beat = 0;
  int rc_beats = 0;

  // request monitor
  bit rq_in_tlp = 1'b0;
  wt_req_hdr_t rq_hdr;
  logic [31:0] rq_dwords[$];
  wt_req_beat_t rq_prev;
  bit rq_prev_stall = 1'b0;

  // credits
  typedef struct {
    longint at;
    int ph;
    int pd;
    int nph;
  } credit_ret_t;

  credit_ret_t credit_ret[$];
  int ph_level;
  int pd_level;
  int nph_level;
  int sent_ph = 0;
  int sent_pd = 0;
  int sent_nph = 0;

  // CHANNELS
  typedef struct {
    longint unsigned addr;
    int len;
    bit irq;
    bit eop;
    int idx;
  } desc_t;

  int ring_log[CHANS];
  int tail[CHANS];
  desc_t posted[CHANS][$];  // not yet written back (C2H) or not yet delivered (H2C)
  desc_t h2c_exp[4][$];
  int h2c_pos[4];
  longint unsigned buf_next[CHANS];
  bit [CHANS-1:0] irq_en = '0;
  bit [CHANS-1:0] wb_en = '0;
  int head_wb[CHANS];
  int done_idx[CHANS];  // next descriptor to be written back
  wt_fifo_t h2c_prev[4];
  bit [3:0] h2c_prev_stall = '0;
  bit [3:0] h2c_open = '0;  // the latest beat taken had no last
  int h2c_closes[4];  // closing beats taken after a halt
  bit [3:0] h2c_hold_low = '0;  // ready held low

  // C2H stream model: bytes accepted on each port, with packet ends and record sizes
  byte unsigned c2h_data[4][$];
  bit c2h_end[4][$];
  bit c2h_user[4][$];
  int c2h_recs[4][$];
  longint c2h_first_at[4][$];  // cycle of each taken record's first beat
  longint c2h_last_at[4][$];  // and of its last beat
  bit [3:0] c2h_in_record = '0;
  byte unsigned src_rec[4][$];
  bit src_user[4];
  wt_fifo_t c2h_prev[4];

  // MSI-X
  bit [VECTORS-1:0] entry_mask = '1;
  longint mask_at[VECTORS];
  bit err_irq_en = 1'b0;
  int msix_msgs[VECTORS];
  longint msix_last[VECTORS];
  int irq_wb[CHANS];  // write-backs of descriptors with IRQ set
  bit [VECTORS-1:0] order_on = '0;  // each message must follow the write-backs it counts
  bit [VECTORS-1:0] msg_each = '0;  // each message needs an IRQ write-back after the one before
  int wb_since_msg[VECTORS];
  int order_wb[VECTORS];
  int order_msgs[VECTORS];
  int order_thr[VECTORS];
  longint link_mask_at = 0;

  // SIZE SETTINGS
  // A request formed before a change of max_read or max_payload may still carry the earlier size.
  // Each change is noted at the first clock edge that samples it.
  localparam int unsigned SIZE_GRACE = 2;  // cycles from that edge to the first request of the new size
  localparam int unsigned REQUESTS_FORMED = 2;  // earlier-size reads, or writes past the packed data
  localparam int unsigned WRITES_FORMED_BYTES = 2048;  // data a C2H channel holds packed for its writes
  wt_link_t link_seen;
  longint read_change_at = -1;
  int read_old_limit = 0;
  int read_old_count[CHANS];
  longint write_change_at = -1;
  int write_old_limit = 0;
  int write_old_bytes[CHANS];
  int write_old_count[CHANS];

  // REGISTER ACCESS
  typedef struct {
    bit write;
    int addr;
    logic [7:0] be;
    logic [63:0] data;
    int id;
  } reg_op_t;

  reg_op_t reg_q[$];
  logic [63:0] reg_result[int];
  int reg_next = 1;
  bit reg_busy = 1'b0;
  int reg_cur = 0;
  longint reg_issue = 0;
  bit reset_access = 1'b0;  // an access in the first cycle out of reset
  bit in_reset = 1'b1;
  int err_pulse_req = 0;

  // M5 hook state
  int m5_stage = 0;
  int m5_index = -1;
  logic [7:0] m5_tag;
  longint unsigned m5_addr;
  int m5_reissues = 0;
  int m5_matched = -1;

  // HOST RESET REQUESTS
  int reset_request = 0;
  logic [63:0] reset_first_value = '0;
  int reset_count = 0;

  // TEST LIBRARY
  class Tb;

    static function automatic void fail(input string message);
      if (errors == 0) begin
        first_error = message;
      end
      errors++;
      phase_shown++;
      if (phase_shown <= 8) begin
        $display("[cycle %0d, %s] error: %s", cycle, phase, message);
      end
    endfunction

    static function automatic void enter(input string name);
      if (errors != phase_errors) begin
        $display("[cycle %0d] %0d errors in phase %s", cycle, errors - phase_errors, phase);
      end
      phase = name;
      phase_errors = errors;
      phase_shown = 0;
      $display("[cycle %0d] %s", cycle, name);
    endfunction

    static function automatic void check(input bit condition, input string message);
      checks++;
      if (!condition) begin
        fail(message);
      end
    endfunction

    // HOST MEMORY AND ADDRESS MAP
    static function automatic byte unsigned pattern(input longint unsigned a);
      longint unsigned x;
      x = (a ^ (a >> 29)) * 64'h9e37_79b9_7f4a_7c15;
      return x[63:56];
    endfunction

    static function automatic byte unsigned mem_rd(input longint unsigned a);
      if (mem.exists(a)) begin
        return mem[a];
      end
      return pattern(a);
    endfunction

    static function automatic void mem_wr64(input longint unsigned a, input logic [63:0] v);
      for (int i = 0; i < 8; i++) begin
        mem[a+i] = v[8*i+:8];
      end
    endfunction

    static function automatic logic [63:0] mem_rd64(input longint unsigned a);
      logic [63:0] v;
      for (int i = 0; i < 8; i++) begin
        v[8*i+:8] = mem_rd(a + i);
      end
      return v;
    endfunction

    static function automatic longint unsigned ring_addr(input int k);
      return 64'h1_0000_0000 + 64'(k) * 64'h10_0000;
    endfunction

    static function automatic longint unsigned wb_addr(input int k);
      return 64'h2_0000_0000 + 64'(k) * 64'h100;
    endfunction

    static function automatic longint unsigned msix_addr(input int v);
      return 64'hfee0_0000 + 64'(v) * 64'h10;
    endfunction

    static function automatic logic [31:0] msix_data(input int v);
      return 32'hc0de_0000 + v;
    endfunction

    static function automatic longint unsigned region_base(input int k);
      return 64'h1000_0000_0000 + (64'(k) << 36);
    endfunction

    static function automatic int buf_chan(input longint unsigned a);
      if ((a >> 39) == 64'h20) begin
        return int'((a >> 36) & 7);
      end
      return -1;
    endfunction

    static function automatic int ring_chan(input longint unsigned a);
      longint unsigned k;
      if ((a >> 32) != 1) begin
        return -1;
      end
      k = (a - 64'h1_0000_0000) >> 20;
      return (k < CHANS) ? int'(k) : -1;
    endfunction

    static function automatic int read_limit(input logic [2:0] max_read);
      return (max_read >= 3'd2) ? 512 : 128 << max_read;
    endfunction

    static function automatic int creg(input int k, input int offset);
      return REG_CHAN + REG_STRIDE * k + offset;
    endfunction

    static function automatic string cname(input int k);
      return (k < 4) ? $sformatf("H2C%0d", k) : $sformatf("C2H%0d", k - 4);
    endfunction

    // READ BOOKKEEPING
    static function automatic bit maybe_retired(input int id);
      return rd[id].retired || cycle >= rd[id].tmo_lo;
    endfunction

    // A read that got no full answer before its latest timeout has timed out.
    static function automatic void settle(input int id);
      if (!rd[id].retired && cycle >= rd[id].tmo_hi) begin
        rd[id].retired = 1'b1;
        rd[id].how = HOW_TIMEOUT;
        rd[id].retired_at = rd[id].tmo_hi;
        exp_timeouts++;
        broken[rd[id].chan] = 1'b1;
      end
    endfunction

    static function automatic void prune(input int k);
      while (chan_reads[k].size() != 0) begin
        settle(chan_reads[k][0]);
        if (!rd[chan_reads[k][0]].retired) begin
          break;
        end
        void'(chan_reads[k].pop_front());
      end
    endfunction

    static function automatic int live_reads(input int k);
      int n = 0;
      foreach (rd[id]) begin
        settle(id);
        if ((k < 0 || rd[id].chan == k) && !rd[id].retired) begin
          n++;
        end
      end
      return n;
    endfunction

    static function automatic int surely_live(input int k, input longint since = NEVER);
      int n = 0;
      foreach (rd[id]) begin
        if (rd[id].chan == k && rd[id].issue < since && !maybe_retired(id)) begin
          n++;
        end
      end
      return n;
    endfunction

    static function automatic void fault(input int k, input bit known_time);
      broken[k] = 1'b1;
      if (known_time && stop_at[k] > cycle + STOP_SLACK) begin
        stop_at[k] = cycle + STOP_SLACK;
      end
    endfunction

    // COMPLETION PLAN
    static function automatic void add_part(input int id, input int seq, input int offset,
                                            input int len, input longint release_at);
      part_t p;
      p.id = id;
      p.seq = seq;
      p.kind = PART_SC;
      p.tag = rd[id].tag;
      p.addr = rd[id].addr + offset;
      p.len = len;
      p.byte_count = rd[id].bytes - offset;
      p.release_at = release_at;
      p.xor_mask = 8'h00;
      parts.push_back(p);
    endfunction

    // Cuts at 64-byte (RCB) or 256-byte address boundaries, parts of at most 256 bytes.
    static function automatic void plan_read(input int id);
      int offset = 0;
      int seq = 0;
      int len;
      int span;
      longint at;
      bit hold;
      longint unsigned a;
      hold = !rd[id].desc && hold_data[rd[id].chan];
      at = cycle + (rd[id].desc ? desc_latency : latency) + ((jitter > 0) ? $urandom_range(jitter) : 0);
      while (offset < rd[id].bytes) begin
        a = rd[id].addr + offset;
        if (split256) begin
          span = 256 - int'(a & 255);
        end else begin
          span = (64 - int'(a & 63)) + 64 * $urandom_range(3);
          if (span > 256) begin
            span = span - 64;
          end
        end
        len = (rd[id].bytes - offset < span) ? rd[id].bytes - offset : span;
        add_part(id, seq, offset, len, hold ? NEVER : at);
        offset += len;
        seq++;
        at += (part_gap > 0) ? $urandom_range(part_gap) : 0;
      end
      rd[id].parts = seq;
      if (!hold && !rd[id].desc && err_chans[rd[id].chan]) begin
        inject_errors(id);
      end
    endfunction

    static function automatic int find_part(input int id, input int seq);
      foreach (parts[i]) begin
        if (parts[i].id == id && parts[i].seq == seq) begin
          return i;
        end
      end
      return -1;
    endfunction

    static function automatic void drop_parts_from(input int id, input int seq);
      for (int i = parts.size() - 1; i >= 0; i--) begin
        if (parts[i].id == id && parts[i].seq >= seq) begin
          parts.delete(i);
        end
      end
    endfunction

    static function automatic void set_kind(input int id, input int seq, input int kind);
      int i = find_part(id, seq);
      if (i < 0) begin
        fail($sformatf("no part %0d of read %0d", seq, id));
        return;
      end
      parts[i].kind = kind;
      case (kind)
        PART_POISON: parts[i].xor_mask = 8'hff;
        PART_UR, PART_CA: drop_parts_from(id, seq + 1);
        PART_MALFORMED: begin
          parts[i].byte_count = parts[i].byte_count + 64;
          parts[i].xor_mask = 8'h3c;
        end
        default: ;
      endcase
    endfunction

    static function automatic void release_read(input int id, input longint at, input int spacing);
      longint t = at;
      for (int s = 0; s < rd[id].parts; s++) begin
        int i = find_part(id, s);
        if (i >= 0) begin
          parts[i].release_at = t;
          t += spacing;
        end
      end
    endfunction

    // Replaces the plan of a held read by parts cut at the given offsets.
    static function automatic void resplit(input int id, input int cuts[$]);
      int bounds[$];
      drop_parts_from(id, 0);
      bounds = cuts;
      bounds.push_back(rd[id].bytes);
      for (int s = 0; s + 1 < bounds.size(); s++) begin
        add_part(id, s, bounds[s], bounds[s+1] - bounds[s], NEVER);
      end
      rd[id].parts = bounds.size() - 1;
    endfunction

    static function automatic void inject_errors(input int id);
      int roll = $urandom_range(999);
      int seq = $urandom_range(rd[id].parts - 1);
      if (roll < drop_pct) begin
        drop_parts_from(id, seq);
      end else if (roll < drop_pct + poison_pct) begin
        set_kind(id, seq, PART_POISON);
      end else if (roll < drop_pct + poison_pct + ur_pct) begin
        set_kind(id, seq, PART_UR);
      end else if (roll < drop_pct + poison_pct + ur_pct + ca_pct) begin
        set_kind(id, seq, PART_CA);
      end
    endfunction

    // Free-standing completion with an explicit tag, for stale and late parts.
    static function automatic void add_stale(input logic [7:0] tag, input longint unsigned addr,
                                             input int len, input int byte_count,
                                             input longint at, input byte unsigned xor_mask);
      part_t p;
      p.id = -1;
      p.seq = 0;
      p.kind = PART_SC;
      p.tag = tag;
      p.addr = addr;
      p.len = len;
      p.byte_count = byte_count;
      p.release_at = at;
      p.xor_mask = xor_mask;
      parts.push_back(p);
    endfunction

    // REQUEST CHECKS
    static function automatic void on_read(input wt_req_hdr_t h);
      longint unsigned start;
      int bytes;
      int k;
      bit desc;
      int id;
      int index;
      int prev;
      int limit;
      rd_tlps++;
      if (h.first_be == 0 || (h.dwords > 1 && h.last_be == 0) || (h.dwords == 1 && h.last_be != 0)
          || h.dwords == 0) begin
        fail($sformatf("MRd with dwords %0d first_be %h last_be %h", h.dwords, h.first_be, h.last_be));
        return;
      end
      start = {h.addr[63:2], 2'b00};
      while (!h.first_be[start[1:0]]) begin
        start++;
      end
      if (h.addr[1:0] != 0 && h.addr[1:0] != start[1:0]) begin
        fail($sformatf("MRd address %h against first_be %h", h.addr, h.first_be));
      end
      bytes = (h.dwords == 1) ? $countones(h.first_be) :
          $countones(h.first_be) + 4 * (int'(h.dwords) - 2) + $countones(h.last_be);
      if ((start >> 12) != ((start + bytes - 1) >> 12)) begin
        fail($sformatf("MRd at %h of %0d bytes crosses 4 KB", start, bytes));
      end
      k = ring_chan(start);
      desc = (k >= 0);
      if (desc) begin
        if (start + bytes > ring_addr(k) + (64'd16 << ring_log[k])) begin
          fail($sformatf("descriptor read at %h past the ring of %s", start, cname(k)));
        end
      end else begin
        k = buf_chan(start);
        if (k < 0 || k >= 4) begin
          fail($sformatf("MRd at %h outside every ring and H2C buffer", start));
          k = 0;
        end
      end
      limit = read_limit(link.max_read);
      if (bytes > limit) begin
        if (read_change_at >= 0 && cycle < read_change_at + SIZE_GRACE && bytes <= read_old_limit) begin
          checks++;
        end else if (read_change_at >= 0 && bytes <= read_old_limit
                     && read_old_count[k] < REQUESTS_FORMED) begin
          read_old_count[k]++;
        end else begin
          fail($sformatf("%s MRd of %0d bytes above the read limit %0d (%0d cycles after a change from %0d)",
                         cname(k), bytes, limit, cycle - read_change_at, read_old_limit));
        end
      end
      if (cycle > stop_at[k]) begin
        fail($sformatf("%s issued a read %0d cycles after it was stopped", cname(k),
                       cycle - stop_at[k] + STOP_SLACK));
      end

      // tag rules
      index = h.tag[WT_DMA_TAG_W-1:0];
      prev = idx_read[index];
      if (prev >= 0) begin
        int owner = rd[prev].chan;
        settle(prev);
        if (!maybe_retired(prev)) begin
          fail($sformatf("index %0d reissued while its read (tag %h, %s) is live", index, rd[prev].tag,
                         cname(owner)));
        end
        foreach (chan_reads[owner][i]) begin
          int earlier = chan_reads[owner][i];
          if (earlier >= prev) begin
            break;
          end
          if (!maybe_retired(earlier)) begin
            fail($sformatf("index %0d reissued before its slot drained: read tag %h of %s ahead of it is live",
                           index, rd[earlier].tag, cname(owner)));
            break;
          end
        end
        if (rd[prev].how == HOW_TIMEOUT || (!rd[prev].retired && cycle >= rd[prev].tmo_lo)) begin
          if (cycle < rd[prev].free_at) begin
            fail($sformatf("index %0d reissued %0d cycles after its timed-out issue, inside the quarantine",
                           index, cycle - rd[prev].issue));
          end
        end
        if (rd[prev].how == HOW_MALFORMED
            && cycle < rd[prev].retired_at + rd[prev].quarantine) begin
          fail($sformatf("index %0d reissued %0d cycles after a malformed completion", index,
                         cycle - rd[prev].retired_at));
        end
        if (h.tag[7:5] != 3'(rd[prev].tag[7:5] + 1)) begin
          fail($sformatf("index %0d issued with generation %0d after %0d", index, h.tag[7:5],
                         rd[prev].tag[7:5]));
        end
        checks++;
      end
      idx_issues[index]++;

      id = rd_next++;
      rd[id] = '{
          tag: h.tag,
          addr: start,
          bytes: bytes,
          chan: k,
          desc: desc,
          issue: cycle,
          tmo_lo: cycle + longint'(timeout_us - 1) * tick - GRANT_SLACK,
          tmo_hi: cycle + longint'(timeout_us) * tick + 40,
          free_at: cycle + longint'(timeout_us - 1 + quarantine * timeout_us) * tick - GRANT_SLACK,
          quarantine: longint'((quarantine + 1) * timeout_us - 1) * tick - GRANT_SLACK,
          next_seq: 0,
          parts: 0,
          sent: 0,
          err: 1'b0,
          retired: 1'b0,
          how: HOW_LIVE,
          retired_at: 0,
          amb: 1'b0
      };
      idx_read[index] = id;
      if (trace) begin
        $display("[cycle %0d] MRd tag %h %s %s at %h, %0d bytes", cycle, h.tag, cname(k), desc ? "descriptors" : "data",
                 start, bytes);
      end
      chan_reads[k].push_back(id);
      prune(k);
      plan_read(id);
      m5_on_read(id);
    endfunction

    static function automatic void on_write(input wt_req_hdr_t h, input logic [31:0] dws[$]);
      longint unsigned start;
      longint unsigned a;
      int bytes;
      int written;
      longint unsigned first_byte;
      longint unsigned end_byte;
      int k;
      int v;
      int limit;
      wr_tlps++;
      if (dws.size() != h.dwords || h.dwords == 0) begin
        fail($sformatf("MWr header says %0d dwords, payload has %0d", h.dwords, dws.size()));
        return;
      end
      start = {h.addr[63:2], 2'b00};
      limit = 128 << link.max_payload;
      if (h.dwords * 4 > limit) begin
        k = buf_chan(start);
        if (write_change_at >= 0 && cycle < write_change_at + SIZE_GRACE && h.dwords * 4 <= write_old_limit)
            begin
          checks++;
        end else if (write_change_at >= 0 && k >= 4 && h.dwords * 4 <= write_old_limit
                     && write_old_bytes[k] + 4 * h.dwords
                        <= WRITES_FORMED_BYTES + REQUESTS_FORMED * write_old_limit) begin
          write_old_bytes[k] += 4 * h.dwords;
          write_old_count[k]++;
        end else begin
          fail($sformatf("MWr of %0d dwords at %h above max payload %0d (%0d cycles after a change from %0d)",
                         h.dwords, start, limit, cycle - write_change_at, write_old_limit));
        end
      end
      if ((start >> 12) != ((start + 4 * h.dwords - 1) >> 12)) begin
        fail($sformatf("MWr at %h of %0d dwords crosses 4 KB", start, h.dwords));
      end
      if ((h.dwords == 1 && h.last_be != 0) || (h.dwords > 1 && h.last_be == 0) || h.first_be == 0) begin
        fail($sformatf("MWr byte enables %h %h for %0d dwords", h.first_be, h.last_be, h.dwords));
      end

      // MSI-X message
      for (v = 0; v < VECTORS; v++) begin
        if (start == msix_addr(v)) begin
          break;
        end
      end
      if (v < VECTORS) begin
        on_msix(v, h, dws[0]);
        return;
      end

      // payload bytes at their addresses
      a = start;
      first_byte = 0;
      end_byte = 0;
      written = 0;
      for (int d = 0; d < dws.size(); d++) begin
        logic [3:0] be;
        be = (d == 0) ? h.first_be : (d == dws.size() - 1) ? h.last_be : 4'hf;
        for (int b = 0; b < 4; b++) begin
          if (be[b]) begin
            mem[a] = dws[d][8*b+:8];
            if (written == 0) begin
              first_byte = a;
            end
            end_byte = a + 1;
            written++;
          end
          a++;
        end
      end
      bytes = 4 * h.dwords;
      if (written != end_byte - first_byte) begin
        fail($sformatf("MWr at %h with byte enables %h %h leaves a hole", start, h.first_be, h.last_be));
      end

      k = buf_chan(start);
      if (k >= 4) begin
        bit owned = 1'b0;
        for (int i = 0; i < posted[k].size() && i < 2; i++) begin
          if (first_byte >= posted[k][i].addr && end_byte <= posted[k][i].addr + posted[k][i].len) begin
            owned = 1'b1;
          end
        end
        if (!owned) begin
          fail($sformatf("MWr at %h (%0d bytes) outside the open buffers of %s", start, bytes, cname(k)));
        end
        c2h_bytes[k-4] += written;
        wr_big += (bytes == 512);
        wr_small += (bytes == 128);
        return;
      end
      k = ring_chan(start);
      if (k >= 4) begin
        on_writeback(k, start, h, dws);
        return;
      end
      for (k = 0; k < CHANS; k++) begin
        if (start == wb_addr(k)) begin
          break;
        end
      end
      if (k < CHANS && h.dwords == 2) begin
        on_head(k, {dws[1], dws[0]});
        return;
      end
      fail($sformatf("MWr at %h (%0d dwords) outside every buffer, ring slot and write-back address", start,
                     h.dwords));
    endfunction

    static function automatic void on_msix(input int v, input wt_req_hdr_t h, input logic [31:0] data);
      bit enabled;
      checks++;
      if (h.dwords != 1 || h.first_be != 4'hf) begin
        fail($sformatf("MSI-X write of vector %0d with %0d dwords, first_be %h", v, h.dwords, h.first_be));
      end
      if (data != msix_data(v)) begin
        fail($sformatf("MSI-X vector %0d sent data %h, table has %h", v, data, msix_data(v)));
      end
      if (entry_mask[v] && cycle > mask_at[v] + MASK_SLACK) begin
        fail($sformatf("MSI-X vector %0d sent while masked", v));
      end
      if ((!link.msix_enable || link.msix_mask) && cycle > link_mask_at + MASK_SLACK) begin
        fail($sformatf("MSI-X vector %0d sent while the function is masked or disabled", v));
      end
      enabled = (v < CHANS) ? irq_en[v] : err_irq_en;
      if (!enabled) begin
        fail($sformatf("MSI-X vector %0d sent without its enable", v));
      end
      if (v < CHANS && surely_live(v) != 0 && broken[v]) begin
        fail($sformatf("MSI-X vector %0d sent while %s still has %0d live reads", v, cname(v), surely_live(v)));
      end
      if (msg_each[v]) begin
        checks++;
        if (wb_since_msg[v] == 0) begin
          fail($sformatf("MSI-X vector %0d message %0d with no IRQ descriptor written back since the one before", v,
                         msix_msgs[v] + 1));
        end
      end
      wb_since_msg[v] = 0;
      msix_msgs[v]++;
      msix_last[v] = cycle;
      if (order_on[v] && irq_wb[v] - order_wb[v] < order_thr[v] * (msix_msgs[v] - order_msgs[v])) begin
        fail($sformatf("MSI-X vector %0d message %0d came before the write-back of its %0d-th event", v,
                       msix_msgs[v] - order_msgs[v], order_thr[v] * (msix_msgs[v] - order_msgs[v])));
      end
    endfunction

    static function automatic void on_writeback(input int k, input longint unsigned start,
                                                input wt_req_hdr_t h, input logic [31:0] dws[$]);
      int j = k - 4;
      int idx;
      logic [63:0] word;
      desc_t d;
      int n;
      int expect_n;
      bit expect_eop;
      bit expect_user;
      idx = int'((start - ring_addr(k)) >> 4);
      if (((start - ring_addr(k)) & 15) != 8 || h.dwords != 2) begin
        fail($sformatf("%s ring write at %h of %0d dwords is not a descriptor write-back", cname(k), start,
                       h.dwords));
        return;
      end
      word = {dws[1], dws[0]};
      if (posted[k].size() == 0) begin
        fail($sformatf("%s wrote back descriptor %0d with none posted", cname(k), idx));
        return;
      end
      d = posted[k][0];
      if (idx != d.idx) begin
        fail($sformatf("%s wrote back descriptor %0d, next in order is %0d", cname(k), idx, d.idx));
        return;
      end
      void'(posted[k].pop_front());
      n = int'(word[31:0]);
      checks++;
      if (!word[32] || word[63:35] != 0) begin
        fail($sformatf("%s descriptor %0d write-back %h: DONE clear or reserved bits set", cname(k), idx, word));
      end

      // expected length from the stream model
      expect_n = 0;
      expect_eop = 1'b0;
      expect_user = 1'b0;
      if (j >= 2) begin
        while (expect_n < d.len && expect_n < c2h_data[j].size()) begin
          expect_n++;
          if (c2h_end[j][expect_n-1]) begin
            expect_eop = 1'b1;
            expect_user = c2h_user[j][expect_n-1];
            break;
          end
        end
      end else begin
        int r = 0;
        while (r < c2h_last_at[j].size() && expect_n + c2h_recs[j][r] <= d.len) begin
          expect_n += c2h_recs[j][r];
          r++;
        end
        // a quiet buffer may end early, at a record boundary where the port paused
        if (n < expect_n) begin
          int m = 0;
          int q = 0;
          while (m < n && q < c2h_recs[j].size()) begin
            m += c2h_recs[j][q];
            q++;
          end
          if (m == n && q > 0 && q < c2h_first_at[j].size() && c2h_first_at[j][q] > c2h_last_at[j][q-1] + 1) begin
            expect_n = n;
          end
        end
      end
      if (n != expect_n) begin
        fail($sformatf("%s descriptor %0d (len %0d) wrote back %0d bytes, expected %0d", cname(k), idx, d.len, n,
                       expect_n));
        n = expect_n;
      end
      if (j >= 2 && (word[33] != expect_eop || (expect_eop && word[34] != expect_user))) begin
        fail($sformatf("%s descriptor %0d EOP %0d USER %0d, expected %0d %0d", cname(k), idx, word[33], word[34],
                       expect_eop, expect_user));
      end
      if (n > c2h_data[j].size()) begin
        fail($sformatf("%s descriptor %0d wrote back %0d bytes, only %0d were sent", cname(k), idx, n,
                       c2h_data[j].size()));
        n = c2h_data[j].size();
      end
      for (int i = 0; i < n; i++) begin
        byte unsigned want = c2h_data[j].pop_front();
        void'(c2h_end[j].pop_front());
        void'(c2h_user[j].pop_front());
        if (mem_rd(d.addr + i) != want) begin
          fail($sformatf("%s buffer %0d byte %0d is %h, stream byte was %h", cname(k), idx, i,
                         mem_rd(d.addr + i), want));
          break;
        end
      end
      for (int i = n; i < d.len; i++) begin
        if (mem.exists(d.addr + i)) begin
          fail($sformatf("%s buffer %0d written at byte %0d past its %0d bytes", cname(k), idx, i, n));
          break;
        end
      end
      if (j < 2) begin
        int left = n;
        while (left > 0 && c2h_recs[j].size() != 0) begin
          left -= c2h_recs[j].pop_front();
          void'(c2h_first_at[j].pop_front());
          void'(c2h_last_at[j].pop_front());
        end
        if (left != 0) begin
          fail($sformatf("%s descriptor %0d ends inside a record", cname(k), idx));
        end
      end
      done_idx[k] = (d.idx + 1) % (1 << ring_log[k]);
      if (d.irq) begin
        irq_wb[k]++;
        wb_since_msg[k]++;
      end
    endfunction

    static function automatic void on_head(input int k, input logic [63:0] word);
      int size = 1 << ring_log[k];
      int step;
      int room;
      checks++;
      if (!wb_en[k]) begin
        fail($sformatf("%s head write-back without WB_EN", cname(k)));
      end
      if (word[63:16] != 0) begin
        fail($sformatf("%s head write-back %h has bits above 15", cname(k), word));
      end
      step = (int'(word[15:0]) - head_wb[k] + size) % size;
      if (k >= 4) begin
        room = (done_idx[k] - head_wb[k] + size) % size;
      end else begin
        room = (tail[k] - head_wb[k] + size) % size;
      end
      if (step == 0 || step > room) begin
        fail($sformatf("%s head write-back %0d after %0d, descriptors done up to %0d", cname(k), word[15:0],
                       head_wb[k], (k >= 4) ? done_idx[k] : tail[k]));
      end
      head_wb[k] = int'(word[15:0]);
    endfunction

    // COMPLETION DELIVERY
    static function automatic wt_cpl_beat_t cpl_beat(input part_t p, input int beat);
      wt_cpl_beat_t b;
      longint unsigned base;
      int dwords;
      b = '0;
      b.valid = 1'b1;
      b.sop = (beat == 0);
      base = {p.addr[63:2], 2'b00};
      dwords = (p.kind == PART_UR || p.kind == PART_CA) ? 0 : int'(((p.addr + p.len + 3) >> 2) - (p.addr >> 2));
      b.eop = (beat == ((dwords + 7) / 8) - 1) || dwords == 0;
      for (int j = 0; j < 8; j++) begin
        int d = 8 * beat + j;
        if (d < dwords) begin
          b.dw_keep[j] = 1'b1;
          for (int i = 0; i < 4; i++) begin
            b.data[32*j+8*i+:8] = mem_rd(base + 4 * d + i) ^ p.xor_mask;
          end
        end
      end
      if (beat == 0) begin
        b.hdr.status = (p.kind == PART_UR) ? WT_CPL_UR : (p.kind == PART_CA) ? WT_CPL_CA : WT_CPL_SC;
        b.hdr.byte_count = 13'(p.byte_count);
        b.hdr.lower_addr = p.addr[6:0];
        b.hdr.dwords = 11'(dwords);
        b.hdr.requester_id = link.requester_id;
        b.hdr.completer_id = COMPLETER_ID;
        b.hdr.tag = p.tag;
        b.hdr.poisoned = (p.kind == PART_POISON);
      end
      return b;
    endfunction

    static function automatic int cpl_beats(input part_t p);
      int dwords;
      if (p.kind == PART_UR || p.kind == PART_CA) begin
        return 1;
      end
      dwords = int'(((p.addr + p.len + 3) >> 2) - (p.addr >> 2));
      return (dwords + 7) / 8;
    endfunction

    static function automatic bit pick_part();
      int cand[$];
      foreach (parts[i]) begin
        if (parts[i].release_at <= cycle && (parts[i].id < 0 || parts[i].seq == rd[parts[i].id].next_seq)) begin
          cand.push_back(i);
          if (!reorder) begin
            break;
          end
        end
      end
      if (cand.size() == 0) begin
        return 1'b0;
      end
      begin
        int i = cand[reorder ? $urandom_range(cand.size() - 1) : 0];
        rc_part = parts[i];
        parts.delete(i);
      end
      rc_beat = 0;
      rc_beats = cpl_beats(rc_part);
      return 1'b1;
    endfunction

    static function automatic void delivered(input part_t p);
      int id = p.id;
      cpl_sent++;
      if (trace) begin
        $display("[cycle %0d] completion tag %h at %h, %0d bytes, byte count %0d, kind %0d", cycle, p.tag, p.addr, p.len,
                 p.byte_count, p.kind);
      end
      if (id < 0) begin
        int index = p.tag[WT_DMA_TAG_W-1:0];
        int cur = idx_read[index];
        if (cur >= 0) begin
          settle(cur);
        end
        if (cur >= 0 && rd[cur].tag == p.tag && !maybe_retired(cur) && p.byte_count == rd[cur].bytes
            && p.addr[6:0] == rd[cur].addr[6:0] && p.len == rd[cur].bytes) begin
          // residual limit: the stale part is taken as the data of the live read
          for (int i = 0; i < p.len; i++) begin
            mem[rd[cur].addr+i] = mem_rd(p.addr + i) ^ p.xor_mask;
          end
          rd[cur].sent = rd[cur].bytes;
          rd[cur].next_seq = rd[cur].parts;
          rd[cur].retired = 1'b1;
          rd[cur].how = HOW_DONE;
          rd[cur].retired_at = cycle;
          drop_parts_from(cur, 0);
          m5_matched = cur;
        end else begin
          exp_dropped++;
        end
        return;
      end
      rd[id].next_seq++;
      settle(id);
      if (rd[id].retired) begin
        exp_dropped++;
        return;
      end
      if (cycle >= rd[id].tmo_lo && !rd[id].amb) begin
        rd[id].amb = 1'b1;
        amb_reads++;
      end
      case (p.kind)
        PART_UR, PART_CA: begin
          exp_poisoned++;
          rd[id].retired = 1'b1;
          rd[id].how = HOW_STATUS;
          rd[id].retired_at = cycle;
          fault(rd[id].chan, 1'b1);
        end
        PART_MALFORMED: begin
          rd[id].retired = 1'b1;
          rd[id].how = HOW_MALFORMED;
          rd[id].retired_at = cycle;
          fault(rd[id].chan, 1'b1);
        end
        default: begin
          rd[id].sent += p.len;
          if (p.kind == PART_POISON) begin
            rd[id].err = 1'b1;
            exp_poisoned++;
            fault(rd[id].chan, 1'b1);
          end
          if (rd[id].sent >= rd[id].bytes) begin
            rd[id].retired = 1'b1;
            rd[id].how = rd[id].err ? HOW_POISONED : HOW_DONE;
            rd[id].retired_at = cycle;
            if (rd[id].err) begin
              fault(rd[id].chan, 1'b1);
            end
          end
        end
      endcase
    endfunction

    // M5 HOOK
    // After the timeout the same stale completion is sent inside the quarantine, against the
    // first reissue and against the reissue that brings the generation round again.
    static function automatic void m5_on_read(input int id);
      int index = rd[id].tag[WT_DMA_TAG_W-1:0];
      if (m5_stage < 2 || index != m5_index) begin
        return;
      end
      m5_reissues++;
      if (m5_stage == 2) begin
        add_stale(m5_tag, m5_addr, 512, 512, cycle, 8'h5a);
        m5_stage = 3;
      end else if (m5_stage == 4 && rd[id].tag == m5_tag) begin
        if (!rd[id].desc && rd[id].bytes == 512 && rd[id].addr[8:0] == 0) begin
          drop_parts_from(id, 0);
          add_stale(m5_tag, m5_addr, 512, 512, cycle + 20, 8'h5a);
          m5_stage = 5;
        end
      end
    endfunction

    // H2C SINKS
    // Beats of H2C0 carry 8 bytes and those of H2C1 to H2C3 32 bytes, each descriptor from a new beat.
    static function automatic void h2c_beat(input int k, input wt_fifo_t b);
      desc_t d;
      int n;
      int width = (k == 0) ? 8 : 32;
      logic [31:0] keep;
      bit last;
      // A stopped channel closes an open packet with one beat of zeros, keep all ones, last and
      // user.
      if (b.user) begin
        checks++;
        if (b.data != '0 || b.keep != ((k == 0) ? 32'hff : '1) || !b.last) begin
          fail($sformatf("H2C%0d closing beat keep %h last %0d data %h", k, b.keep, b.last, b.data));
        end
        // a timeout is known to the model only at its latest cycle, so a channel with faults
        // planned may close first
        if (!(broken[k] || err_chans[k]) || !h2c_open[k]) begin
          fail($sformatf("H2C%0d closing beat on a %s", k, h2c_open[k] ? "running channel" : "closed packet"));
        end
        h2c_open[k] = 1'b0;
        h2c_closes[k]++;
        return;
      end
      h2c_open[k] = !b.last;
      if (h2c_exp[k].size() == 0) begin
        fail($sformatf("H2C%0d beat %h with no descriptor data expected", k, b.data));
        return;
      end
      d = h2c_exp[k][0];
      n = (d.len - h2c_pos[k] < width) ? d.len - h2c_pos[k] : width;
      keep = 32'((33'd1 << n) - 1);
      last = d.eop && (h2c_pos[k] + n == d.len);
      checks++;
      if (b.keep != keep || b.last != last || b.user) begin
        fail($sformatf("H2C%0d descriptor at %h offset %0d: keep %h last %0d user %0d, expected keep %h last %0d",
                       k, d.addr, h2c_pos[k], b.keep, b.last, b.user, keep, last));
      end
      for (int i = 0; i < n; i++) begin
        if (b.data[8*i+:8] != mem_rd(d.addr + h2c_pos[k] + i)) begin
          fail($sformatf("H2C%0d data at %h is %h, memory has %h (%s)", k, d.addr + h2c_pos[k] + i,
                         b.data[8*i+:8], mem_rd(d.addr + h2c_pos[k] + i),
                         (b.data[8*i+:8] == (mem_rd(d.addr + h2c_pos[k] + i) ^ 8'hff)) ? "poisoned data" :
                         "another read's data"));
          break;
        end
      end
      h2c_bytes[k] += n;
      h2c_pos[k] += n;
      if (h2c_pos[k] == d.len) begin
        void'(h2c_exp[k].pop_front());
        h2c_pos[k] = 0;
      end
    endfunction

    // C2H SOURCES
    static function automatic void new_record(input int j);
      int len;
      src_rec[j].delete();
      if (j == 0) begin
        len = 64;
      end else if (j == 1) begin
        int units = $urandom_range(9, 2);
        int headline = $urandom_range(32 * (units - 1), 32 * (units - 2) + 1);
        logic [63:0] w0 = {$urandom, $urandom};
        w0[8:0] = 9'(headline);
        w0[13:9] = 5'(units);
        len = 32 * units;
        for (int i = 0; i < 8; i++) begin
          src_rec[j].push_back(w0[8*i+:8]);
        end
      end else begin
        len = $urandom_range(pkt_max, pkt_min);
      end
      while (src_rec[j].size() < len) begin
        src_rec[j].push_back(8'($urandom));
      end
      src_user[j] = (j >= 2) ? 1'($urandom) : 1'b0;
      if (j < 2) begin
        c2h_recs[j].push_back(len);
      end
    endfunction

    static function automatic wt_fifo_t c2h_next(input int j);
      wt_fifo_t b = '0;
      int width = (j < 2) ? 8 : 32;
      int n;
      if (src_rec[j].size() == 0) begin
        if (c2h_budget[j] == 0) begin
          return b;
        end
        if (c2h_budget[j] > 0) begin
          c2h_budget[j]--;
        end
        new_record(j);
      end
      if (c2h_bad_in[j] == 1) begin
        b.valid = 1'b1;
        b.data = {8{$urandom}};
        b.keep = 32'h0000_ff0f;
        return b;
      end
      if (c2h_bad_in[j] > 1) begin
        c2h_bad_in[j]--;
      end
      n = (src_rec[j].size() < width) ? src_rec[j].size() : width;
      b.valid = 1'b1;
      for (int i = 0; i < n; i++) begin
        b.data[8*i+:8] = src_rec[j][i];
      end
      b.keep = 32'((33'd1 << n) - 1);
      b.last = (n == src_rec[j].size());
      b.user = b.last && src_user[j];
      return b;
    endfunction

    static function automatic void c2h_taken(input int j, input wt_fifo_t b);
      int n = $countones(b.keep);
      if (j >= 2 && b.keep == 32'h0000_ff0f) begin
        c2h_bad_in[j] = 0;
        c2h_bad_taken[j] = 1'b1;
        return;
      end
      if (j < 2 && !c2h_in_record[j]) begin
        c2h_first_at[j].push_back(cycle);
      end
      if (j < 2 && b.last) begin
        c2h_last_at[j].push_back(cycle);
      end
      c2h_in_record[j] = !b.last;
      for (int i = 0; i < n; i++) begin
        c2h_data[j].push_back(b.data[8*i+:8]);
        c2h_end[j].push_back(b.last && i == n - 1);
        c2h_user[j].push_back(b.user);
        void'(src_rec[j].pop_front());
      end
    endfunction

    // RESET OF THE MODEL
    static function automatic void model_reset();
      rd.delete();
      parts.delete();
      rc_active = 1'b0;
      rq_in_tlp = 1'b0;
      rq_prev_stall = 1'b0;
      h2c_prev_stall = '0;
      h2c_open = '0;
      for (int i = 0; i < TAGS; i++) begin
        idx_read[i] = -1;
        idx_issues[i] = 0;
      end
      for (int k = 0; k < CHANS; k++) begin
        chan_reads[k].delete();
        stop_at[k] = NEVER;
        posted[k].delete();
        ring_log[k] = 4;
        tail[k] = 0;
        head_wb[k] = 0;
        done_idx[k] = 0;
        irq_wb[k] = 0;
      end
      for (int j = 0; j < 4; j++) begin
        h2c_exp[j].delete();
        h2c_pos[j] = 0;
        c2h_data[j].delete();
        c2h_end[j].delete();
        c2h_user[j].delete();
        c2h_recs[j].delete();
        c2h_first_at[j].delete();
        c2h_last_at[j].delete();
        c2h_in_record[j] = 1'b0;
        src_rec[j].delete();
        c2h_budget[j] = 0;
      end
      for (int v = 0; v < VECTORS; v++) begin
        wb_since_msg[v] = 0;
        msix_msgs[v] = 0;
        msix_last[v] = 0;
        mask_at[v] = 0;
      end
      for (int k = 0; k < CHANS; k++) begin
        read_old_count[k] = 0;
        write_old_bytes[k] = 0;
        write_old_count[k] = 0;
      end
      read_change_at = -1;
      write_change_at = -1;
      msg_each = '0;
      broken = '0;
      irq_en = '0;
      wb_en = '0;
      entry_mask = '1;
      err_irq_en = 1'b0;
      exp_timeouts = 0;
      exp_dropped = 0;
      exp_poisoned = 0;
      amb_reads = 0;
      timeout_us = 50;
      quarantine = 4;
      tick = 250;
      credit_ret.delete();
      ph_level = ph_max;
      pd_level = pd_max;
      nph_level = nph_max;
      c2h_on = '0;
      m5_stage = 0;
    endfunction

    // REGISTER ACCESS
    static task automatic reg_access(input bit write, input int addr, input logic [7:0] be,
                                     input logic [63:0] data, output logic [63:0] result);
      int id = reg_next++;
      reg_q.push_back('{write: write, addr: addr, be: be, data: data, id: id});
      while (!reg_result.exists(id)) begin
        @(posedge clk);
      end
      result = reg_result[id];
      reg_result.delete(id);
    endtask

    static task automatic wr(input int addr, input logic [63:0] data, input logic [7:0] be = 8'hff);
      logic [63:0] unused;
      reg_access(1'b1, addr, be, data, unused);
    endtask

    static task automatic rd_reg(input int addr, output logic [63:0] data);
      reg_access(1'b0, addr, 8'hff, '0, data);
    endtask

    static task automatic expect_reg(input int addr, input logic [63:0] want, input string what);
      logic [63:0] got;
      rd_reg(addr, got);
      check(got == want, $sformatf("%s at %h reads %h, expected %h", what, addr, got, want));
    endtask

    static task automatic wait_cycles(input int n);
      repeat (n) @(posedge clk);
    endtask

    // CHANNEL CONTROL
    static task automatic set_engine(input int t, input int q, input int cycles_per_us);
      wr(REG_TIMEOUT, 64'(t));
      wr(REG_QUARANTINE, 64'(q));
      wr(REG_TICK, 64'(cycles_per_us));
      timeout_us = t;
      quarantine = q;
      tick = cycles_per_us;
    endtask

    static task automatic msix_setup();
      for (int v = 0; v < VECTORS; v++) begin
        wr(REG_MSIX + 16 * v, {32'(msix_addr(v) >> 32), 32'(msix_addr(v))});
        wr(REG_MSIX + 16 * v + 8, {32'h0, msix_data(v)});
        entry_mask[v] = 1'b0;
      end
    endtask

    static task automatic chan_start(input int k, input int log_size, input bit irq, input bit wb,
                                     input int count_thr = 1, input int time_thr = 0);
      ring_log[k] = log_size;
      tail[k] = 0;
      head_wb[k] = 0;
      done_idx[k] = 0;
      posted[k].delete();
      if (k < 4) begin
        h2c_exp[k].delete();
        h2c_pos[k] = 0;
      end
      wr(creg(k, R_RING_BASE), ring_addr(k));
      wr(creg(k, R_RING_SIZE), 64'(log_size));
      wr(creg(k, R_HEAD), 64'd0);
      wr(creg(k, R_TAIL), 64'd0);
      wr(creg(k, R_WB_ADDR), wb_addr(k));
      wr(creg(k, R_IRQ), {32'h0, 16'(time_thr), 16'(count_thr)});
      irq_en[k] = irq;
      wb_en[k] = wb;
      broken[k] = 1'b0;
      stop_at[k] = NEVER;
      wr(creg(k, R_CONTROL), CTL_RUN | (irq ? CTL_IRQ_EN : 64'h0) | (wb ? CTL_WB_EN : 64'h0));
    endtask

    // Writes a descriptor into the ring, without the doorbell.
    static function automatic void post(input int k, input int len, input bit irq, input bit eop,
                                        input int misalign = 0);
      desc_t d;
      longint unsigned slot;
      d.addr = buf_next[k] + misalign;
      d.len = len;
      d.irq = irq;
      d.eop = eop;
      d.idx = tail[k];
      buf_next[k] = (d.addr + len + 64'd4095 + 64'(512 * $urandom_range(7))) & ~64'd511;
      slot = ring_addr(k) + 16 * tail[k];
      mem_wr64(slot, d.addr);
      mem_wr64(slot + 8, {30'h0, eop, irq, 32'(len)});
      tail[k] = (tail[k] + 1) % (1 << ring_log[k]);
      posted[k].push_back(d);
      if (k < 4) begin
        h2c_exp[k].push_back(d);
      end
    endfunction

    static task automatic doorbell(input int k);
      wr(creg(k, R_TAIL), 64'(tail[k]));
    endtask

    static task automatic status(input int k, output int state, output int cause, output int tags);
      logic [63:0] v;
      longint since = cycle;
      rd_reg(creg(k, R_STATUS), v);
      state = int'(v[1:0]);
      cause = int'(v[11:8]);
      tags = int'(v[21:16]);
      if (state == ST_HALTED || state == ST_IDLE) begin
        if (surely_live(k) != 0) begin
          fail($sformatf("%s reports state %0d with %0d reads still outstanding", cname(k), state,
                         surely_live(k)));
        end
        if (tags != 0 && state == ST_HALTED) begin
          fail($sformatf("%s halted with %0d tags in flight", cname(k), tags));
        end
      end
      if (tags < surely_live(k, since)) begin
        fail($sformatf("%s STATUS shows %0d tags in flight, the host has %0d outstanding", cname(k), tags,
                       surely_live(k, since)));
      end
    endtask

    static task automatic wait_state(input int k, input int want, input int limit, output int cause);
      int state;
      int tags;
      longint deadline = cycle + limit;
      do begin
        wait_cycles(8);
        status(k, state, cause, tags);
      end while (state != want && cycle < deadline);
      check(state == want, $sformatf("%s in state %0d after %0d cycles, expected %0d", cname(k), state, limit,
                                     want));
    endtask

    static task automatic clear_chan(input int k);
      int cause;
      wr(creg(k, R_CONTROL), CTL_CLEAR);
      wait_state(k, ST_IDLE, 2000, cause);
      check(cause == 0, $sformatf("%s cause %0d after CLEAR", cname(k), cause));
      stop_at[k] = NEVER;
    endtask

    static task automatic stop_chan(input int k);
      int cause;
      wr(creg(k, R_CONTROL), 64'h0);
      wait_state(k, ST_IDLE, 20000, cause);
    endtask

    // Waits deadline the H2C port has sent what it holds, then forgets the rest of the stream.
    static task automatic h2c_flush(input int k);
      longint quiet_since = cycle;
      while (cycle < quiet_since + 200) begin
        @(posedge clk);
        if (h2c[k].valid) begin
          quiet_since = cycle;
        end
      end
      if (broken[k] && h2c_open[k]) begin
        fail($sformatf("H2C%0d packet left open after the halt", k));
      end
      h2c_exp[k].delete();
      h2c_pos[k] = 0;
    endtask

    static task automatic wait_parts(input int limit);
      longint deadline = cycle + limit;
      bit pending;
      do begin
        wait_cycles(16);
        pending = rc_active;
        foreach (parts[i]) begin
          if (parts[i].release_at != NEVER) begin
            pending = 1'b1;
          end
        end
      end while (pending && cycle < deadline);
      check(!pending, "completions still queued at the time limit");
    endtask

    // Every H2C expectation met, every C2H stream byte written back.
    static task automatic wait_done(input bit [CHANS-1:0] chans, input int limit);
      longint deadline = cycle + limit;
      bit busy;
      do begin
        wait_cycles(64);
        busy = 1'b0;
        for (int k = 0; k < 4; k++) begin
          if (chans[k] && !broken[k] && h2c_exp[k].size() != 0) begin
            busy = 1'b1;
          end
        end
        for (int j = 0; j < 4; j++) begin
          if (chans[j+4] && !broken[j+4] && (src_rec[j].size() != 0 || c2h_budget[j] != 0
              || (j >= 2 && c2h_data[j].size() != 0))) begin
            busy = 1'b1;
          end
        end
      end while (busy && cycle < deadline);
      for (int k = 0; k < 4; k++) begin
        if (chans[k] && !broken[k]) begin
          check(h2c_exp[k].size() == 0, $sformatf("H2C%0d still expects %0d descriptors (offset %0d)", k,
                                                  h2c_exp[k].size(), h2c_pos[k]));
        end
      end
      for (int j = 0; j < 4; j++) begin
        if (chans[j+4] && !broken[j+4]) begin
          check(c2h_budget[j] == 0 && src_rec[j].size() == 0,
                $sformatf("C2H%0d source still holds %0d bytes", j, src_rec[j].size()));
          if (j >= 2) begin
            check(c2h_data[j].size() == 0, $sformatf("C2H%0d has %0d stream bytes not written back", j,
                                                     c2h_data[j].size()));
          end
        end
      end
    endtask

    // Counters against the host's count, once every answer has gone and every timeout has run.
    static task automatic counters_check(input string where);
      logic [63:0] v_tags;
      logic [63:0] v_timeouts;
      logic [63:0] v_dropped;
      logic [63:0] v_poisoned;
      longint deadline = cycle;
      int dt;
      int dd;
      wait_parts(200000);
      foreach (rd[id]) begin
        if (!rd[id].retired && rd[id].tmo_hi > deadline) begin
          deadline = rd[id].tmo_hi;
        end
      end
      while (cycle < deadline + 64) begin
        @(posedge clk);
      end
      void'(live_reads(-1));
      rd_reg(REG_TAGS, v_tags);
      rd_reg(REG_TIMEOUTS, v_timeouts);
      rd_reg(REG_CPL_DROPPED, v_dropped);
      rd_reg(REG_POISONED, v_poisoned);
      dt = int'(v_timeouts[31:0]) - exp_timeouts;
      dd = int'(v_dropped[31:0]) - exp_dropped;
      check(v_tags[5:0] == 0, $sformatf("%s: TAGS shows %0d live tags with none outstanding", where, v_tags[5:0]));
      check(dt >= 0 && dt <= amb_reads && dd == dt,
            $sformatf("%s: TIMEOUTS %0d and CPL_DROPPED %0d, expected %0d and %0d (%0d reads answered at their timeout)",
                      where, v_timeouts[31:0], v_dropped[31:0], exp_timeouts, exp_dropped, amb_reads));
      check(v_poisoned[31:0] == exp_poisoned, $sformatf("%s: POISONED %0d, expected %0d", where, v_poisoned[31:0],
                                                        exp_poisoned));
      exp_timeouts += dt;
      exp_dropped += dd;
      amb_reads = 0;
    endtask

    static task automatic check_state(input int k, input int want_state, input int want_cause,
                                      input string what);
      int state;
      int cause;
      int tags;
      status(k, state, cause, tags);
      check(state == want_state && cause == want_cause,
            $sformatf("%s: %s state %0d cause %0d, expected %0d %0d", what, cname(k), state, cause, want_state,
                      want_cause));
    endtask

    static function automatic int newest_read(input int k, input bit desc);
      int found = -1;
      foreach (rd[id]) begin
        if (rd[id].chan == k && rd[id].desc == desc) begin
          found = id;
        end
      end
      return found;
    endfunction

    static task automatic wait_read(input int k, input int later, output int id);
      longint deadline = cycle + 20000;
      do begin
        @(posedge clk);
        id = newest_read(k, 1'b0);
      end while ((id < 0 || id <= later) && cycle < deadline);
      if (id < 0 || id <= later) begin
        fail($sformatf("%s issued no data read", cname(k)));
        id = -1;
      end
    endtask

    // Background traffic on H2C2 and H2C3, 512-byte aligned reads, to cycle the indexes.
    static task automatic background(input int descs);
      for (int i = 0; i < descs; i++) begin
        post(2 + (i % 2), 4096, 1'b0, 1'b1);
      end
      doorbell(2);
      doorbell(3);
    endtask

    // TESTS
    static task automatic test_registers();
      int unmapped[8] = '{'h1248, 'h1300, 'h1ff8, 'h2090, 'h27f8, 'h2808, 'h2ff8, 'h1fc0};
      enter("registers");
      for (int k = 0; k < CHANS; k++) begin
        expect_reg(creg(k, R_RING_BASE), 64'h0, {cname(k), " RING_BASE reset"});
        expect_reg(creg(k, R_RING_SIZE), 64'h4, {cname(k), " RING_SIZE reset"});
        expect_reg(creg(k, R_TAIL), 64'h0, {cname(k), " TAIL reset"});
        expect_reg(creg(k, R_HEAD), 64'h0, {cname(k), " HEAD reset"});
        expect_reg(creg(k, R_CONTROL), 64'h0, {cname(k), " CONTROL reset"});
        expect_reg(creg(k, R_STATUS), 64'h0, {cname(k), " STATUS reset"});
        expect_reg(creg(k, R_WB_ADDR), 64'h0, {cname(k), " WB_ADDR reset"});
        expect_reg(creg(k, R_IRQ), 64'h1, {cname(k), " IRQ reset"});
      end
      expect_reg(REG_TIMEOUT, 64'd50, "TIMEOUT reset");
      expect_reg(REG_QUARANTINE, 64'd4, "QUARANTINE reset");
      expect_reg(REG_TICK, 64'd250, "TICK reset");
      expect_reg(REG_QUOTA, 64'd16, "QUOTA reset");
      expect_reg(REG_ERR_IRQ, 64'd1, "ERR_IRQ reset");
      expect_reg(REG_TAGS, 64'd0, "TAGS reset");
      expect_reg(REG_CPL_DROPPED, 64'd0, "CPL_DROPPED reset");
      expect_reg(REG_TIMEOUTS, 64'd0, "TIMEOUTS reset");
      expect_reg(REG_POISONED, 64'd0, "POISONED reset");
      for (int v = 0; v < VECTORS; v++) begin
        expect_reg(REG_MSIX + 16 * v, 64'h0, $sformatf("MSI-X %0d address reset", v));
        expect_reg(REG_MSIX + 16 * v + 8, 64'h1_0000_0000, $sformatf("MSI-X %0d data and control reset", v));
      end
      expect_reg(REG_PBA, 64'h0, "PBA reset");

      // field widths and read-as-zero bits
      wr(creg(5, R_RING_BASE), 64'hffff_ffff_ffff_ffff);
      expect_reg(creg(5, R_RING_BASE), 64'hffff_ffff_ffff_ffc0, "RING_BASE low bits");
      wr(creg(5, R_RING_SIZE), 64'hffff_ffff_ffff_ff02);
      expect_reg(creg(5, R_RING_SIZE), 64'h4, "RING_SIZE below 4");
      wr(creg(5, R_RING_SIZE), 64'h0f);
      expect_reg(creg(5, R_RING_SIZE), 64'hf, "RING_SIZE 15");
      wr(creg(5, R_WB_ADDR), 64'hffff_ffff_ffff_ffff);
      expect_reg(creg(5, R_WB_ADDR), 64'hffff_ffff_ffff_fff8, "WB_ADDR low bits");
      wr(creg(5, R_IRQ), 64'hffff_ffff_ffff_ffff);
      expect_reg(creg(5, R_IRQ), 64'hffff_ffff, "IRQ width");
      wr(creg(5, R_TAIL), 64'hffff_ffff_ffff_1234);
      expect_reg(creg(5, R_TAIL), 64'h1234, "TAIL width");
      wr(creg(5, R_HEAD), 64'hffff_ffff_ffff_4321);
      expect_reg(creg(5, R_HEAD), 64'h4321, "HEAD written while idle");
      wr(creg(5, R_CONTROL), 64'hc);
      expect_reg(creg(5, R_CONTROL), 64'hc, "CONTROL IRQ_EN and WB_EN");
      check_state(5, ST_IDLE, 0, "without RUN");

      // dword halves
      wr(creg(6, R_RING_BASE), 64'h1234_5678_0000_0000, 8'hf0);
      wr(creg(6, R_RING_BASE), 64'h0000_0000_9abc_def0, 8'h0f);
      expect_reg(creg(6, R_RING_BASE), 64'h1234_5678_9abc_dec0, "RING_BASE by halves");
      wr(creg(6, R_RING_BASE), 64'hffff_ffff_0000_0000, 8'h0f);
      expect_reg(creg(6, R_RING_BASE), 64'h1234_5678_0000_0000, "RING_BASE low half alone");
      wr(REG_TIMEOUT, 64'hffff_ffff_ffff_ffff);
      expect_reg(REG_TIMEOUT, 64'hffff, "TIMEOUT width");
      wr(REG_QUARANTINE, 64'hffff_ffff_ffff_ffff);
      expect_reg(REG_QUARANTINE, 64'hff, "QUARANTINE width");
      wr(REG_TICK, 64'hffff_ffff_ffff_ffff);
      expect_reg(REG_TICK, 64'h3ff, "TICK width");
      wr(REG_QUOTA, 64'd32);
      expect_reg(REG_QUOTA, 64'd32, "QUOTA 32");
      wr(REG_ERR_IRQ, 64'hffff_ffff_ffff_ffff);
      expect_reg(REG_ERR_IRQ, 64'h1_ffff_ffff, "ERR_IRQ width");
      wr(REG_TAGS, 64'hffff);
      expect_reg(REG_TAGS, 64'h0, "TAGS is read-only");
      wr(REG_MSIX + 16 * 3, 64'hffff_ffff_ffff_ffff);
      expect_reg(REG_MSIX + 16 * 3, 64'hffff_ffff_ffff_fffc, "MSI-X address low bits");

      // unmapped offsets
      foreach (unmapped[i]) begin
        wr(unmapped[i], 64'hffff_ffff_ffff_ffff);
        expect_reg(unmapped[i], 64'h0, $sformatf("unmapped offset %h", unmapped[i]));
      end

      // back to reset values
      for (int k = 0; k < CHANS; k++) begin
        wr(creg(k, R_CONTROL), 64'h0);
        wr(creg(k, R_RING_BASE), 64'h0);
        wr(creg(k, R_RING_SIZE), 64'h4);
        wr(creg(k, R_HEAD), 64'h0);
        wr(creg(k, R_TAIL), 64'h0);
        wr(creg(k, R_WB_ADDR), 64'h0);
        wr(creg(k, R_IRQ), 64'h1);
      end
      set_engine(50, 4, 250);
      wr(REG_QUOTA, 64'd16);
      wr(REG_ERR_IRQ, 64'd1);
      wr(REG_MSIX + 16 * 3, 64'h0);
    endtask

    static task automatic start_all(input int log_size, input bit irq, input bit wb);
      for (int k = 0; k < CHANS; k++) begin
        chan_start(k, log_size, irq, wb);
      end
    endtask

    // H2C descriptors of random lengths and alignments, C2H buffers and sources.
    static task automatic traffic(input int descs, input bit odd, input int limit);
      for (int i = 0; i < descs; i++) begin
        for (int k = 0; k < 4; k++) begin
          int len = odd ? $urandom_range(3000, 1) : 64 * $urandom_range(64, 1);
          if (k == 0) begin
            len = 16 * $urandom_range(100, 1);
          end
          post(k, len, 1'b0, 1'($urandom), odd ? $urandom_range(63) : 0);
        end
      end
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < ((j < 2) ? 2 * descs : 3 * descs); i++) begin
          post(4 + j, (j < 2) ? 64 * $urandom_range(40, 5) : 32 * $urandom_range(100, 4), 1'b0, 1'b0,
               odd ? $urandom_range(63) : 0);
        end
        c2h_budget[j] = (j == 0) ? descs * 16 : (j == 1) ? descs * 6 : descs;
        c2h_on[j] = 1'b1;
      end
      for (int k = 0; k < CHANS; k++) begin
        doorbell(k);
      end
      wait_done('1, limit);
    endtask

    static task automatic test_basic();
      enter("basic");
      start_all(8, 1'b0, 1'b1);
      traffic(6, 1'b0, 200000);
      counters_check("basic traffic");
    endtask

    static task automatic test_random(input int rounds);
      enter("random");
      reorder = 1'b1;
      jitter = 400;
      part_gap = 30;
      rq_ready_pct = 70;
      rc_valid_pct = 85;
      rc_gap_pct = 5;
      h2c_ready_pct = 60;
      c2h_valid_pct = 70;
      credit_delay = 60;
      for (int r = 0; r < rounds; r++) begin
        split256 = 1'($urandom);
        traffic(12, 1'b1, 800000);
        counters_check($sformatf("random round %0d", r));
      end
      reorder = 1'b0;
      jitter = 0;
      part_gap = 0;
      rq_ready_pct = 100;
      rc_valid_pct = 100;
      rc_gap_pct = 0;
      h2c_ready_pct = 100;
      c2h_valid_pct = 100;
      credit_delay = 40;
    endtask

    // Credits held at zero stop every request; the credit check runs on every TLP.
    static task automatic test_credits();
      enter("credits");
      ph_max = 4;
      pd_max = 40;
      nph_max = 2;
      credit_delay = 150;
      credit_levels();
      for (int i = 0; i < 4; i++) begin
        post(1, 2048, 1'b0, 1'b1);
      end
      for (int i = 0; i < 8; i++) begin
        post(6, 1024, 1'b0, 1'b0);
      end
      c2h_on[2] = 1'b1;
      c2h_budget[2] = 6;
      pkt_max = 500;
      doorbell(1);
      doorbell(6);
      wait_cycles(300);
      credit_freeze = 1'b1;
      wait_cycles(2000);
      credit_freeze = 1'b0;
      wait_done(8'b0100_0010, 100000);

      // One header credit of each kind, returned within a few cycles, so every TLP meets a level
      // that the registered copy shows late.
      ph_max = 1;
      pd_max = 16;
      nph_max = 1;
      credit_delay = 2;
      credit_levels();
      for (int i = 0; i < 4; i++) begin
        post(2, 1500, 1'b0, 1'b1, $urandom_range(63));
      end
      for (int i = 0; i < 6; i++) begin
        post(6, 512, 1'b0, 1'b0);
      end
      c2h_budget[2] = 4;
      doorbell(2);
      doorbell(6);
      wait_done(8'b0100_0100, 100000);

      ph_max = 32;
      pd_max = 512;
      nph_max = 32;
      credit_delay = 40;
      credit_levels();
      pkt_max = 600;
      counters_check("credits");
    endtask

    // New maxima take effect once every credit has come back.
    static task automatic credit_levels();
      while (credit_ret.size() != 0) begin
        @(posedge clk);
      end
      ph_level = ph_max;
      pd_level = pd_max;
      nph_level = nph_max;
    endtask

    static function automatic void release_held(input int k, input int except);
      foreach (parts[i]) begin
        if (parts[i].id >= 0 && parts[i].id != except && parts[i].release_at == NEVER && rd[parts[i].id].chan == k)
            begin
          parts[i].release_at = cycle + latency;
        end
      end
    endfunction

    static function automatic void drop_held(input int k);
      for (int i = parts.size() - 1; i >= 0; i--) begin
        if (parts[i].id >= 0 && parts[i].release_at == NEVER && rd[parts[i].id].chan == k) begin
          parts.delete(i);
        end
      end
    endfunction

    // One data read of H2C1, held deadline the test plans its completions.
    static task automatic one_read(input int len, input int misalign, output int id);
      int prior = newest_read(1, 1'b0);
      hold_data[1] = 1'b1;
      post(1, len, 1'b0, 1'b1, misalign);
      doorbell(1);
      wait_read(1, prior, id);
      hold_data[1] = 1'b0;
    endtask

    static task automatic restart(input int k);
      clear_chan(k);
      if (k < 4) begin
        h2c_flush(k);
      end
      chan_start(k, 8, irq_en[k], wb_en[k]);
    endtask

    static task automatic test_m1();
      int first;
      int second;
      int prior = newest_read(1, 1'b0);
      enter("M1");
      hold_data[1] = 1'b1;
      post(1, 512, 1'b0, 1'b0);
      post(1, 512, 1'b0, 1'b1);
      for (int i = 0; i < 6; i++) begin
        post(1, 1024, 1'b0, 1'b1);
      end
      doorbell(1);
      wait_read(1, prior, first);
      wait_read(1, first, second);
      hold_data[1] = 1'b0;
      release_held(1, first);
      // the older read waits, the younger completes at once, and more reads want tags
      release_read(second, cycle, 0);
      background(16);
      wait_cycles(3000);
      check(!rd[first].retired, "M1: first read retired early");
      release_read(first, cycle, 4);
      wait_done(8'b0000_1110, 100000);
      counters_check("M1");
    endtask

    static task automatic test_m2();
      int id;
      enter("M2");
      // the last part waits while every other index cycles, well inside the timeout
      set_engine(2000, 4, 250);
      one_read(512, 0, id);
      resplit(id, '{0, 256});
      set_kind(id, 0, PART_POISON);
      release_read(id, cycle, 0);
      parts[find_part(id, 1)].release_at = NEVER;
      background(24);
      wait_done(8'b0000_1100, 200000);
      check(!rd[id].retired, "M2: poisoned read retired before its last part");
      begin
        int state;
        int cause;
        int tags;
        status(1, state, cause, tags);
        check(state == ST_RUNNING || state == ST_DRAINING, $sformatf("M2: state %0d before the last part", state));
      end
      parts[find_part(id, 1)].release_at = cycle;
      wait_parts(2000);
      check(rd[id].how == HOW_POISONED, "M2: read did not retire with error");
      check_state(1, ST_HALTED, 3, "M2");
      counters_check("M2");
      restart(1);
      set_engine(50, 4, 250);
    endtask

    static task automatic test_m3();
      int id;
      int issues;
      int index;
      enter("M3");
      set_engine(8, 2, 250);
      one_read(512, 0, id);
      index = rd[id].tag[WT_DMA_TAG_W-1:0];
      resplit(id, '{0, 256});
      set_kind(id, 0, PART_MALFORMED);
      release_read(id, cycle, 0);
      parts[find_part(id, 1)].release_at = NEVER;
      wait_parts(2000);
      check(rd[id].how == HOW_MALFORMED, "M3: malformed part not delivered");
      issues = idx_issues[index];
      while (idx_issues[index] < issues + 8 && cycle < rd[id].issue + 400000) begin
        background(16);
        wait_done(8'b0000_1100, 100000);
      end
      check(idx_issues[index] >= issues + 8, $sformatf("M3: index %0d reused %0d times", index,
                                                       idx_issues[index] - issues));
      parts[find_part(id, 1)].release_at = cycle;
      wait_parts(2000);
      check_state(1, ST_HALTED, 6, "M3");
      counters_check("M3");
      restart(1);
      set_engine(50, 4, 250);
    endtask

    static task automatic test_m4();
      int id;
      enter("M4");
      set_engine(8, 2, 250);
      one_read(512, 0, id);
      resplit(id, '{0, 256});
      set_kind(id, 0, PART_MALFORMED);
      release_read(id, cycle, 0);
      parts[find_part(id, 1)].release_at = rd[id].issue + longint'((quarantine + 1) * timeout_us) * tick - 30;
      background(40);
      wait_done(8'b0000_1100, 400000);
      wait_parts(int'((quarantine + 1) * timeout_us * tick) + 2000);
      check_state(1, ST_HALTED, 6, "M4");
      counters_check("M4");
      restart(1);
      set_engine(50, 4, 250);
    endtask

    static task automatic test_m5();
      int id;
      int cause;
      enter("M5");
      set_engine(6, 1, 250);
      m5_matched = -1;
      one_read(512, 0, id);
      m5_index = rd[id].tag[WT_DMA_TAG_W-1:0];
      m5_tag = rd[id].tag;
      m5_addr = rd[id].addr;
      drop_parts_from(id, 0);

      // (a) inside the quarantine
      wait_state(1, ST_HALTED, longint'(timeout_us + 2) * tick, cause);
      check(cause == 2, $sformatf("M5: cause %0d after the timeout", cause));
      add_stale(m5_tag, m5_addr, 512, 512, cycle, 8'h5a);
      wait_parts(2000);
      counters_check("M5 inside the quarantine");

      // (b) against the first reissue, (c) against the eighth
      m5_stage = 2;
      m5_reissues = 0;
      while (m5_stage < 5 && cycle < rd[id].issue + 2000000) begin
        if (m5_stage == 3 && m5_reissues >= 1) begin
          m5_stage = 4;
        end
        background(16);
        wait_done(8'b0000_1100, 200000);
      end
      check(m5_stage == 5, $sformatf("M5: generation never came round (stage %0d, %0d reissues)", m5_stage,
                                     m5_reissues));
      wait_parts(4000);
      check(m5_matched >= 0, "M5: the stale part was not taken by the eighth request");
      if (m5_matched >= 0) begin
        $display("[cycle %0d] M5: stale tag %h taken by the read at %h after %0d reissues of index %0d", cycle,
                 m5_tag, rd[m5_matched].addr, m5_reissues, m5_index);
      end
      wait_done(8'b0000_1100, 200000);
      m5_stage = 0;
      counters_check("M5 residual limit");
      restart(1);
      set_engine(50, 4, 250);
    endtask

    static task automatic test_p1();
      int id;
      enter("P1");
      // 32 then 64 bytes, one beat then two, on consecutive cycles
      one_read(96, 32, id);
      resplit(id, '{0, 32});
      release_read(id, cycle, 0);
      wait_done(8'b0000_0010, 20000);
      check(rd[id].how == HOW_DONE, "P1: split read not retired by its completion");
      // 32 and 32 bytes, one beat each
      one_read(64, 32, id);
      resplit(id, '{0, 32});
      release_read(id, cycle, 0);
      wait_done(8'b0000_0010, 20000);
      counters_check("P1 back-to-back parts");
      check_state(1, ST_RUNNING, 0, "P1 after good parts");
      // a part then UR on the next cycle
      one_read(64, 32, id);
      resplit(id, '{0, 32});
      set_kind(id, 1, PART_UR);
      release_read(id, cycle, 0);
      wait_parts(2000);
      counters_check("P1 part then UR");
      check_state(1, ST_HALTED, 4, "P1 part then UR");
      restart(1);
      one_read(64, 32, id);
      resplit(id, '{0, 32});
      set_kind(id, 1, PART_CA);
      release_read(id, cycle, 0);
      wait_parts(2000);
      counters_check("P1 part then CA");
      check_state(1, ST_HALTED, 5, "P1 part then CA");
      restart(1);
    endtask

    // The last part is swept across the tick on which the timer runs out.
    static task automatic test_p2();
      int id;
      int state;
      int cause;
      int tags;
      logic [63:0] prior;
      logic [63:0] later;
      int timed_out = 0;
      enter("P2");
      set_engine(2, 1, 25);
      desc_latency = 4;
      for (int d = 20; d < 64; d++) begin
        rd_reg(REG_TIMEOUTS, prior);
        one_read(32, 0, id);
        release_read(id, rd[id].issue + d, 0);
        wait_parts(400);
        wait_cycles(120);
        status(1, state, cause, tags);
        rd_reg(REG_TIMEOUTS, later);
        if (state == ST_HALTED) begin
          timed_out++;
          check(cause == 2 && later == prior + 1,
                $sformatf("P2 delay %0d: halted with cause %0d, TIMEOUTS %0d to %0d", d, cause, prior, later));
          restart(1);
        end else begin
          check(later == prior && h2c_exp[1].size() == 0,
                $sformatf("P2 delay %0d: state %0d, TIMEOUTS %0d to %0d, %0d descriptors undelivered", d, state,
                          prior, later, h2c_exp[1].size()));
        end
      end
      check(timed_out > 0 && timed_out < 44, $sformatf("P2: %0d of 44 sweeps timed out", timed_out));
      $display("[cycle %0d] P2: %0d of 44 delays timed out, the others retired by their completion", cycle, timed_out);
      counters_check("P2");
      desc_latency = 250;
      set_engine(50, 4, 250);
    endtask

    // A timeout of one read against the issue and the retire of others of the same channel.
    static task automatic test_p3();
      int a;
      int b;
      int cause;
      enter("P3");
      set_engine(2, 1, 25);
      desc_latency = 4;
      latency = 4;
      for (int d = 0; d < 24; d++) begin
        int prior = newest_read(1, 1'b0);
        hold_data[1] = 1'b1;
        post(1, 256, 1'b0, 1'b0);
        post(1, 256, 1'b0, 1'b1);
        post(1, 256, 1'b0, 1'b1);
        doorbell(1);
        wait_read(1, prior, a);
        wait_read(1, a, b);
        hold_data[1] = 1'b0;
        drop_parts_from(a, 0);
        resplit(b, '{0});
        release_read(b, rd[a].issue + 20 + d, 0);
        if (d % 3 == 0) begin
          fault(1, 1'b1);
          wr(creg(1, R_CONTROL), CTL_ABORT);
        end
        wait_state(1, ST_HALTED, 600, cause);
        drop_held(1);
        restart(1);
      end
      counters_check("P3");
      desc_latency = 250;
      latency = 250;
      set_engine(50, 4, 250);
    endtask

    static task automatic test_abort();
      int cause;
      int msgs;
      int closes;
      enter("abort");
      set_engine(20, 2, 250);
      stop_chan(1);
      h2c_flush(1);
      chan_start(1, 8, 1'b1, 1'b1);
      // events counted while the vector was disabled go out now
      wait_cycles(600);
      msgs = msix_msgs[1];
      latency = 1500;
      for (int i = 0; i < 6; i++) begin
        post(1, 4096, 1'b0, 1'b1);
      end
      doorbell(1);
      background(8);
      wait_cycles(600);
      check(live_reads(1) > 1, $sformatf("abort: %0d reads in flight", live_reads(1)));
      check(msix_msgs[1] == msgs, "abort: message on vector 1 before the abort");
      fault(1, 1'b1);
      wr(creg(1, R_CONTROL), CTL_ABORT | CTL_RUN | CTL_IRQ_EN);
      wait_state(1, ST_HALTED, 20000, cause);
      check(cause == 1, $sformatf("abort: cause %0d", cause));
      wait_cycles(200);
      check(msix_msgs[1] == msgs + 1, $sformatf("abort: %0d messages on vector 1 for entering halted",
                                                msix_msgs[1] - msgs));
      latency = 250;
      wait_done(8'b0000_1100, 100000);
      counters_check("abort");
      restart(1);
      post(1, 3000, 1'b0, 1'b1);
      doorbell(1);
      wait_done(8'b0000_1110, 100000);

      // A beat held with ready low stays through ABORT, the drain, the halt and CLEAR, and the
      // open packet is closed once it is taken.
      post(1, 3000, 1'b0, 1'b1);
      doorbell(1);
      while (!h2c[1].valid) begin
        @(posedge clk);
      end
      h2c_hold_low[1] = 1'b1;
      closes = h2c_closes[1];
      wait_cycles(20);
      fault(1, 1'b1);
      wr(creg(1, R_CONTROL), CTL_ABORT | CTL_RUN | CTL_IRQ_EN);
      wait_state(1, ST_HALTED, 20000, cause);
      check(cause == 1, $sformatf("abort with ready low: cause %0d", cause));
      check(h2c[1].valid, "abort with ready low: beat withdrawn at the halt");
      clear_chan(1);
      check(h2c[1].valid, "abort with ready low: beat withdrawn at CLEAR");
      h2c_hold_low[1] = 1'b0;
      restart(1);
      check(h2c_closes[1] == closes + 1, $sformatf("abort with ready low: %0d closing beats",
                                                   h2c_closes[1] - closes));
      post(1, 1000, 1'b0, 1'b1);
      doorbell(1);
      wait_done(8'b0000_0010, 100000);
      set_engine(50, 4, 250);
    endtask

    // Completions of H2C1 go unanswered while the others run on.
    static task automatic test_timeout_isolation();
      int cause;
      enter("timeout isolation");
      set_engine(6, 2, 250);
      err_chans = 8'b0000_0010;
      drop_pct = 300;
      for (int i = 0; i < 8; i++) begin
        post(1, 2048, 1'b0, 1'b1);
      end
      doorbell(1);
      c2h_budget[2] = 30;
      c2h_budget[0] = 30;
      for (int i = 0; i < 12; i++) begin
        post(4, 1024, 1'b0, 1'b0);
      end
      for (int i = 0; i < 32; i++) begin
        post(6, 1024, 1'b0, 1'b0);
      end
      doorbell(4);
      doorbell(6);
      background(16);
      wait_state(1, ST_HALTED, 40000, cause);
      check(cause == 2, $sformatf("timeout isolation: cause %0d", cause));
      drop_pct = 0;
      err_chans = '0;
      wait_done(8'b0101_1100, 200000);
      counters_check("timeout isolation");
      restart(1);
      post(1, 2048, 1'b0, 1'b1);
      doorbell(1);
      wait_done(8'b0000_0010, 50000);
      set_engine(50, 4, 250);
    endtask

    // Poisoned, UR and CA completions on H2C3 while the other channels run.
    static task automatic test_errors();
      int state;
      int cause;
      int tags;
      enter("errors");
      set_engine(10, 2, 250);
      for (int round = 0; round < 3; round++) begin
        err_chans = 8'b0000_1000;
        poison_pct = (round == 0) ? 300 : 0;
        ur_pct = (round == 1) ? 300 : 0;
        ca_pct = (round == 2) ? 300 : 0;
        reorder = 1'b1;
        jitter = 200;
        for (int i = 0; i < 6; i++) begin
          post(3, 4096, 1'b0, 1'b1);
          post(2, 4096, 1'b0, 1'b1);
        end
        doorbell(3);
        doorbell(2);
        wait_state(3, ST_HALTED, 40000, cause);
        check(cause == 3 + round, $sformatf("errors round %0d: cause %0d", round, cause));
        err_chans = '0;
        wait_done(8'b0000_0100, 100000);
        counters_check($sformatf("errors round %0d", round));
        restart(3);
      end
      poison_pct = 0;
      ur_pct = 0;
      ca_pct = 0;
      reorder = 1'b0;
      jitter = 0;
      set_engine(50, 4, 250);
    endtask

    // Length 0 and lengths above 2^24 halt the channel with cause 7.
    static task automatic test_desc_error();
      int cause;
      enter("descriptor error");
      post(2, 0, 1'b0, 1'b1);
      void'(h2c_exp[2].pop_back());
      broken[2] = 1'b1;
      doorbell(2);
      wait_state(2, ST_HALTED, 20000, cause);
      check(cause == 7, $sformatf("H2C2 descriptor of length 0: cause %0d", cause));
      restart(2);
      post(3, 1, 1'b0, 1'b1);
      void'(h2c_exp[3].pop_back());
      mem_wr64(ring_addr(3) + 16 * posted[3][posted[3].size()-1].idx + 8, 64'h0000_0002_0100_0001);
      broken[3] = 1'b1;
      doorbell(3);
      wait_state(3, ST_HALTED, 20000, cause);
      check(cause == 7, $sformatf("H2C3 descriptor above 2^24 bytes: cause %0d", cause));
      restart(3);
      post(2, 1000, 1'b0, 1'b1);
      doorbell(2);
      wait_done(8'b0000_0100, 20000);
    endtask

    // A C2H2 beat with a hole in keep halts the channel with cause 8 and nothing of its buffer is
    // written back. A C2H2 buffer length that is not a multiple of 32 is a descriptor error.
    static task automatic test_keep_error();
      int cause;
      int done_before;
      enter("keep error");
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
      for (int i = 0; i < 4; i++) begin
        post(6, 1024, 1'b0, 1'b0, $urandom_range(63));
      end
      doorbell(6);
      done_before = done_idx[6];
      pkt_min = 300;
      c2h_bad_in[2] = 4;
      c2h_bad_taken[2] = 1'b0;
      broken[6] = 1'b1;
      c2h_budget[2] = 1;
      c2h_on[2] = 1'b1;
      wait_state(6, ST_HALTED, 20000, cause);
      check(cause == 8, $sformatf("C2H2 beat with a hole in keep: cause %0d", cause));
      check(c2h_bad_taken[2], "C2H2 beat with a hole in keep was not taken");
      check(done_idx[6] == done_before, $sformatf("C2H2 wrote back %0d buffers around a bad beat",
                                                  done_idx[6] - done_before));
      c2h_on[2] = 1'b0;
      c2h_budget[2] = 0;
      c2h_bad_in[2] = 0;
      c2h_bad_taken[2] = 1'b0;
      pkt_min = 1;
      wait_cycles(50);
      src_rec[2].delete();
      c2h_data[2].delete();
      c2h_end[2].delete();
      c2h_user[2].delete();
      restart(6);

      post(6, 1000, 1'b0, 1'b0);
      doorbell(6);
      wait_state(6, ST_HALTED, 20000, cause);
      check(cause == 7, $sformatf("C2H2 buffer of 1000 bytes: cause %0d", cause));
      restart(6);

      for (int i = 0; i < 6; i++) begin
        post(6, 32 * $urandom_range(40, 4), 1'b0, 1'b0, $urandom_range(63));
      end
      doorbell(6);
      c2h_budget[2] = 4;
      c2h_on[2] = 1'b1;
      wait_done(8'b0100_0000, 100000);

      // the two halts counted on vector 6 go out before the MSI-X phase counts its own
      stop_chan(6);
      chan_start(6, 8, 1'b1, 1'b1);
      wait_cycles(600);
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
    endtask

    // C2H2 takes a packet into its port FIFO with no buffer posted, one beat a cycle until the
    // FIFO is full, then fills the buffers posted afterwards.
    static task automatic test_port_fifo();
      int taken = 0;
      int waits = 0;
      int low_at = -1;
      longint deadline = cycle + 2000;
      enter("port FIFO");
      pkt_min = 4096;
      pkt_max = 4096;
      c2h_budget[2] = 1;
      c2h_on[2] = 1'b1;
      while (waits < 100 && cycle < deadline) begin
        @(posedge clk);
        #1;
        if (c2h[2].valid && c2h_ready[2]) begin
          taken++;
          check(waits == 0, $sformatf("C2H2 ready rose again after %0d beats with no buffer", taken));
        end else if (c2h[2].valid) begin
          if (waits == 0) begin
            low_at = taken;
          end
          waits++;
        end
      end
      check(low_at >= 0, "C2H2 took a whole packet of 128 beats with no buffer");
      check(low_at >= 64, $sformatf("C2H2 ready fell after %0d beats with no buffer and an empty FIFO",
                                    low_at));
      for (int i = 0; i < 4; i++) begin
        post(6, 1024, 1'b0, 1'b0, $urandom_range(63));
      end
      doorbell(6);
      wait_done(8'b0100_0000, 20000);
      pkt_min = 1;
      pkt_max = 600;
    endtask

    // RUN is cleared while a C2H2 beat with a hole in keep waits in the port FIFO behind beats
    // that no fetched buffer can take. The channel goes idle at once, and the next run writes the
    // beats ahead of the bad one into its first buffer, then halts with cause 8.
    static task automatic test_run_clear_held();
      int cause;
      int done_before;
      longint deadline;
      longint cleared;
      enter("RUN cleared with a bad beat held");
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
      post(6, 256, 1'b0, 1'b0, $urandom_range(63));
      doorbell(6);
      pkt_min = 4096;
      pkt_max = 4096;
      c2h_bad_in[2] = 20;
      c2h_bad_taken[2] = 1'b0;
      c2h_budget[2] = 1;
      c2h_on[2] = 1'b1;
      deadline = cycle + 4000;
      while (!c2h_bad_taken[2] && cycle < deadline) begin
        @(posedge clk);
      end
      check(c2h_bad_taken[2], "RUN cleared with a bad beat held: the bad beat was not taken");
      c2h_on[2] = 1'b0;
      wait_cycles(600);
      check(done_idx[6] == 1, $sformatf("RUN cleared with a bad beat held: %0d buffers written back before",
                                        done_idx[6]));
      wr(creg(6, R_CONTROL), 64'h0);
      cleared = cycle;
      wait_state(6, ST_IDLE, 100, cause);
      check(cause == 0, $sformatf("RUN cleared with a bad beat held: idle with cause %0d", cause));
      $display("RESULT RUN cleared with a bad C2H2 beat held: idle read back %0d cycles after the write",
               cycle - cleared);

      // the held beats fill the next run's first buffer up to the bad one
      broken[6] = 1'b1;
      done_before = done_idx[6];
      post(6, 1024, 1'b0, 1'b0, $urandom_range(63));
      doorbell(6);
      wr(creg(6, R_CONTROL), CTL_RUN | CTL_WB_EN);
      wait_state(6, ST_HALTED, 20000, cause);
      check(cause == 8, $sformatf("RUN cleared with a bad beat held: next run halted with cause %0d", cause));
      check(done_idx[6] == done_before, "RUN cleared with a bad beat held: buffer of the bad beat written back");
      c2h_budget[2] = 0;
      c2h_bad_in[2] = 0;
      c2h_bad_taken[2] = 1'b0;
      pkt_min = 1;
      pkt_max = 600;
      src_rec[2].delete();
      c2h_data[2].delete();
      c2h_end[2].delete();
      c2h_user[2].delete();
      restart(6);
      c2h_on[2] = 1'b1;

      // the halt counted on vector 6 goes out before the MSI-X phase counts its own
      stop_chan(6);
      chan_start(6, 8, 1'b1, 1'b1);
      wait_cycles(600);
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
    endtask

    // Two whole packets and the start of a third wait in the C2H2 port FIFO with no buffer, and a
    // beat with a hole in keep follows them. Buffers are then posted, so the packets end their
    // buffers in the cycles just before the bad beat reaches the buffer step. Both buffers must be
    // written back before the halt with cause 8.
    static task automatic test_keep_after_packets();
      int cause;
      int done_before;
      longint deadline;
      enter("bad beat behind held packets");
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
      done_before = done_idx[6];
      pkt_min = 256;
      pkt_max = 256;
      c2h_bad_in[2] = 21;
      c2h_bad_taken[2] = 1'b0;
      c2h_budget[2] = 3;
      c2h_on[2] = 1'b1;
      deadline = cycle + 2000;
      while (!c2h_bad_taken[2] && cycle < deadline) begin
        @(posedge clk);
      end
      check(c2h_bad_taken[2], "bad beat behind held packets: the bad beat was not taken");
      c2h_on[2] = 1'b0;
      wait_cycles(100);
      check(done_idx[6] == done_before, "bad beat behind held packets: written back with no buffer");

      broken[6] = 1'b1;
      for (int i = 0; i < 3; i++) begin
        post(6, 1024, 1'b0, 1'b0, $urandom_range(63));
      end
      doorbell(6);
      wait_state(6, ST_HALTED, 20000, cause);
      check(cause == 8, $sformatf("bad beat behind held packets: halted with cause %0d", cause));
      check(done_idx[6] == done_before + 2,
            $sformatf("bad beat behind held packets: %0d of the 2 ended buffers written back",
                      done_idx[6] - done_before));
      c2h_budget[2] = 0;
      c2h_bad_in[2] = 0;
      c2h_bad_taken[2] = 1'b0;
      pkt_min = 1;
      pkt_max = 600;
      src_rec[2].delete();
      c2h_data[2].delete();
      c2h_end[2].delete();
      c2h_user[2].delete();
      restart(6);
      c2h_on[2] = 1'b1;

      // the halt counted on vector 6 goes out before the MSI-X phase counts its own
      stop_chan(6);
      chan_start(6, 8, 1'b1, 1'b1);
      wait_cycles(600);
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
    endtask

    static task automatic c2h_events(input int count);
      for (int i = 0; i < count; i++) begin
        post(6, 2048, 1'b1, 1'b0);
        doorbell(6);
        c2h_budget[2] = 1;
        wait_done(8'b0100_0000, 20000);
        wait_cycles(100);
      end
    endtask

    static task automatic test_msix();
      logic [63:0] pba;
      int base;
      longint t0;
      enter("MSI-X");
      pkt_max = 300;
      // coalescing by count
      stop_chan(6);
      chan_start(6, 8, 1'b1, 1'b1, 3, 0);
      wait_cycles(600);
      base = msix_msgs[6];
      order_on[6] = 1'b1;
      order_wb[6] = irq_wb[6];
      order_msgs[6] = msix_msgs[6];
      order_thr[6] = 3;
      c2h_events(2);
      check(msix_msgs[6] == base, "MSI-X: message before the count threshold");
      c2h_events(1);
      wait_cycles(200);
      check(msix_msgs[6] == base + 1, $sformatf("MSI-X: %0d messages after 3 events, expected 1",
                                                msix_msgs[6] - base));
      c2h_events(6);
      wait_cycles(200);
      check(msix_msgs[6] == base + 3, $sformatf("MSI-X: %0d messages after 9 events, expected 3",
                                                msix_msgs[6] - base));
      order_on[6] = 1'b0;

      // coalescing by time
      wr(creg(6, R_IRQ), {32'h0, 16'd3, 16'd100});
      base = msix_msgs[6];
      c2h_events(1);
      t0 = cycle;
      while (msix_msgs[6] == base && cycle < t0 + 6 * tick) begin
        @(posedge clk);
      end
      check(msix_msgs[6] == base + 1 && msix_last[6] >= t0 + 1 * tick && msix_last[6] <= t0 + 4 * tick + 200,
            $sformatf("MSI-X time threshold: %0d messages, last %0d cycles after the event", msix_msgs[6] - base,
                      msix_last[6] - t0));

      // entry mask and PBA
      wr(creg(6, R_IRQ), {32'h0, 16'd0, 16'd1});
      wr(REG_MSIX + 16 * 6 + 8, {32'h1, msix_data(6)});
      entry_mask[6] = 1'b1;
      mask_at[6] = cycle;
      base = msix_msgs[6];
      c2h_events(1);
      wait_cycles(500);
      check(msix_msgs[6] == base, "MSI-X: message from a masked entry");
      rd_reg(REG_PBA, pba);
      check(pba[6] == 1'b1 && pba[8:0] == 9'h40, $sformatf("MSI-X: PBA %h with vector 6 masked and pending", pba));
      wr(REG_MSIX + 16 * 6 + 8, {32'h0, msix_data(6)});
      entry_mask[6] = 1'b0;
      wait_cycles(200);
      check(msix_msgs[6] == base + 1, "MSI-X: pending message not sent after unmask");
      rd_reg(REG_PBA, pba);
      check(pba[8:0] == 0, $sformatf("MSI-X: PBA %h after the send", pba));

      // function mask
      link.msix_mask = 1'b1;
      link_mask_at = cycle;
      c2h_events(1);
      wait_cycles(500);
      check(msix_msgs[6] == base + 1, "MSI-X: message under the function mask");
      rd_reg(REG_PBA, pba);
      check(pba[6] == 1'b1, $sformatf("MSI-X: PBA %h under the function mask", pba));
      link.msix_mask = 1'b0;
      link_mask_at = cycle;
      wait_cycles(200);
      check(msix_msgs[6] == base + 2, "MSI-X: message not sent after the function mask cleared");

      // vector 8 counts error events
      wr(REG_ERR_IRQ, {31'h0, 1'b1, 16'd0, 16'd3});
      err_irq_en = 1'b1;
      base = msix_msgs[8];
      for (int i = 0; i < 7; i++) begin
        err_pulse_req++;
        wait_cycles(60);
      end
      wait_cycles(200);
      check(msix_msgs[8] == base + 2, $sformatf("MSI-X vector 8: %0d messages for 7 events, expected 2",
                                                msix_msgs[8] - base));
      wr(REG_ERR_IRQ, {31'h0, 1'b1, 16'd2, 16'd100});
      wait_cycles(4 * tick);
      check(msix_msgs[8] == base + 3, "MSI-X vector 8: the remaining event not sent by time");
      wr(REG_ERR_IRQ, 64'd1);
      err_irq_en = 1'b0;
      pkt_max = 600;
      stop_chan(6);
      chan_start(6, 8, 1'b0, 1'b1);
    endtask

    static task automatic test_host_reset();
      logic [63:0] v;
      enter("host reset");
      reorder = 1'b1;
      jitter = 300;
      for (int k = 0; k < 4; k++) begin
        for (int i = 0; i < 4; i++) begin
          post(k, (k == 0) ? 1024 : 4096, 1'b0, 1'b1);
        end
        doorbell(k);
      end
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 8; i++) begin
          post(4 + j, 2048, 1'b0, 1'b0);
        end
        doorbell(4 + j);
        c2h_budget[j] = -1;
        c2h_on[j] = 1'b1;
      end
      wait_cycles(1500 + $urandom_range(500));
      check(live_reads(-1) > 0, "host reset: no read in flight");
      reset_pulse(12);
      rd_reg(REG_TAGS, v);
      check(v == 0, "host reset: TAGS not cleared");
      test_registers();
      reorder = 1'b0;
      jitter = 0;
    endtask

    static task automatic reset_pulse(input int cycles);
      reset_first_value = '1;
      reset_request = cycles;
      while (reset_request != 0 || in_reset || reg_busy) begin
        @(posedge clk);
      end
      check(reset_first_value == 64'h4, $sformatf("access in the first cycle after reset read %h",
                                                  reset_first_value));
    endtask

    static task automatic setup_after_reset();
      set_engine(50, 4, 250);
      msix_setup();
    endtask

  endclass

  // CONTROLLER AND PORT MODELS

  always @(posedge clk) begin
    cycle++;

    // SIZE CHANGES
    if (link.max_read != link_seen.max_read) begin
      read_old_limit = Tb::read_limit(link_seen.max_read);
      read_change_at = cycle;
      for (int k = 0; k < CHANS; k++) begin
        read_old_count[k] = 0;
      end
    end
    if (link.max_payload != link_seen.max_payload) begin
      write_old_limit = 128 << link_seen.max_payload;
      write_change_at = cycle;
      for (int k = 0; k < CHANS; k++) begin
        write_old_bytes[k] = 0;
        write_old_count[k] = 0;
      end
    end
    link_seen = link;

    // HOST RESET
    if (reset_request > 0 && !in_reset) begin
      rst_n <= 1'b0;
      in_reset = 1'b1;
      reset_count = reset_request;
      reset_request = 0;
    end else if (in_reset && reset_count > 0) begin
      reset_count--;
      if (reset_count == 0) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
        reset_access = 1'b1;
        Tb::model_reset();
      end
    end

    if (!rst_n) begin
      if (rq.valid || rc_ready || reg_rsp.valid || h2c[0].valid || h2c[1].valid || h2c[2].valid || h2c[3].valid
          || c2h_ready != 0) begin
        Tb::fail($sformatf("port active in host reset: rq %0d rc_ready %0d reg_rsp %0d h2c %b c2h_ready %b",
                           rq.valid, rc_ready, reg_rsp.valid,
                           {h2c[3].valid, h2c[2].valid, h2c[1].valid, h2c[0].valid}, c2h_ready));
      end
      rc <= '0;
      reg_req <= '0;
      if (reg_busy && reg_cur >= 0) begin
        reg_result[reg_cur] = '0;
      end
      reg_busy = 1'b0;
      for (int j = 0; j < 4; j++) begin
        c2h[j] <= '0;
        c2h_prev[j] = '0;
      end
      credit <= '{posted_hdr: 8'(ph_max), posted_data: 12'(pd_max), nonposted_hdr: 8'(nph_max)};
      ph_level = ph_max;
      pd_level = pd_max;
      nph_level = nph_max;
      sent_ph = 0;
      sent_pd = 0;
      sent_nph = 0;
    end else begin
      automatic int now_ph = 0;
      automatic int now_pd = 0;
      automatic int now_nph = 0;

      // REQUESTS
      if (rq_prev_stall && rq != rq_prev) begin
        Tb::fail("RQ beat changed before it was accepted");
      end
      rq_prev_stall = rq.valid && !rq_ready;
      rq_prev = rq;
      if (rq.valid && rq_ready) begin
        if (rq.sop) begin
          automatic int need_pd;
          if (rq_in_tlp) begin
            Tb::fail("RQ sop inside a TLP");
          end
          if (!link.link_up || !link.bus_master) begin
            Tb::fail("request with link down or bus master disabled");
          end
          rq_in_tlp = 1'b1;
          rq_hdr = rq.hdr;
          rq_dwords.delete();
          if (rq.hdr.kind == WT_TLP_MRD) begin
            now_nph = 1;
            if (int'(credit.nonposted_hdr) - sent_nph < 1) begin
              Tb::fail($sformatf("MRd without a non-posted header credit (level %0d, sent %0d)",
                                 credit.nonposted_hdr, sent_nph));
            end
          end else begin
            need_pd = (4 * int'(rq.hdr.dwords) + 15) / 16;
            now_ph = 1;
            now_pd = need_pd;
            if (int'(credit.posted_hdr) - sent_ph < 1 || int'(credit.posted_data) - sent_pd < need_pd) begin
              Tb::fail($sformatf("MWr of %0d dwords without credits (levels %0d/%0d, sent %0d/%0d)", rq.hdr.dwords,
                                 credit.posted_hdr, credit.posted_data, sent_ph, sent_pd));
            end
          end
        end else if (!rq_in_tlp) begin
          Tb::fail("RQ beat without sop");
        end
        if (rq_in_tlp) begin
          automatic int n = $countones(rq.dw_keep);
          if (rq.dw_keep != 8'((9'd1 << n) - 1) || (!rq.eop && n != 8)) begin
            Tb::fail($sformatf("RQ dw_keep %b on a %s beat", rq.dw_keep, rq.eop ? "last" : "middle"));
          end
          for (int d = 0; d < n; d++) begin
            rq_dwords.push_back(rq.data[32*d+:32]);
          end
          if (rq.eop) begin
            rq_in_tlp = 1'b0;
            if (rq_hdr.requester_id != link.requester_id) begin
              Tb::fail($sformatf("request with requester ID %h", rq_hdr.requester_id));
            end
            if (rq_hdr.kind == WT_TLP_MRD) begin
              if (rq_dwords.size() != 0) begin
                Tb::fail("MRd with payload");
              end
              Tb::on_read(rq_hdr);
            end else if (rq_hdr.kind == WT_TLP_MWR) begin
              Tb::on_write(rq_hdr, rq_dwords);
            end else begin
              Tb::fail($sformatf("RQ TLP of kind %0d", rq_hdr.kind));
            end
          end
        end
      end
      rq_ready <= ($urandom_range(99) < rq_ready_pct);

      // CREDITS
      // The level falls in the cycle after the TLP, visible one cycle later, so the requester
      // covers the previous cycle's TLP itself.
      ph_level -= sent_ph;
      pd_level -= sent_pd;
      nph_level -= sent_nph;
      sent_ph = now_ph;
      sent_pd = now_pd;
      sent_nph = now_nph;
      if (now_ph + now_nph > 0) begin
        credit_ret.push_back('{at: cycle + credit_delay + $urandom_range(credit_delay / 2), ph: now_ph, pd: now_pd,
                               nph: now_nph});
      end
      while (credit_ret.size() != 0 && credit_ret[0].at <= cycle) begin
        ph_level += credit_ret[0].ph;
        pd_level += credit_ret[0].pd;
        nph_level += credit_ret[0].nph;
        void'(credit_ret.pop_front());
      end
      if (credit_freeze) begin
        credit <= '0;
      end else begin
        credit <= '{posted_hdr: 8'(ph_level), posted_data: 12'(pd_level), nonposted_hdr: 8'(nph_level)};
      end

      // COMPLETIONS
      if (rc.valid && rc_ready) begin
        if (rc_beat == rc_beats - 1) begin
          Tb::delivered(rc_part);
          rc_active = 1'b0;
        end else begin
          rc_beat++;
        end
      end
      if (!rc.valid || rc_ready) begin
        if (!rc_active) begin
          rc_active = Tb::pick_part();
        end
        if (rc_active && ((rc_beat == 0) ? ($urandom_range(99) < rc_valid_pct) : ($urandom_range(99) >= rc_gap_pct)))
            begin
          rc <= Tb::cpl_beat(rc_part, rc_beat);
        end else begin
          rc <= '0;
        end
      end

      // H2C SINKS
      for (int k = 0; k < 4; k++) begin
        // a beat holds until it is taken, also on a channel that halts
        if (h2c_prev_stall[k] && h2c[k] != h2c_prev[k]) begin
          Tb::fail($sformatf("H2C%0d beat changed or withdrawn before it was accepted", k));
        end
        h2c_prev_stall[k] = h2c[k].valid && !h2c_ready[k];
        h2c_prev[k] = h2c[k];
        if (h2c[k].valid && h2c_ready[k]) begin
          Tb::h2c_beat(k, h2c[k]);
        end
      end
      for (int k = 0; k < 4; k++) begin
        h2c_ready[k] <= ($urandom_range(99) < h2c_ready_pct) && !h2c_hold_low[k];
      end

      // C2H SOURCES
      for (int j = 0; j < 4; j++) begin
        if (c2h[j].valid && c2h_ready[j]) begin
          Tb::c2h_taken(j, c2h[j]);
          c2h_prev[j] = '0;
        end
        // the source stops after a bad beat, so it never presents a beat the halted channel
        // would leave on the port
        if (!c2h_prev[j].valid) begin
          if (c2h_on[j] && !c2h_bad_taken[j] && $urandom_range(99) < c2h_valid_pct) begin
            c2h_prev[j] = Tb::c2h_next(j);
          end
        end
        c2h[j] <= c2h_prev[j];
      end

      // ERROR EVENTS
      if (err_pulse_req > 0 && !err_event) begin
        err_event <= 1'b1;
        err_pulse_req--;
      end else begin
        err_event <= 1'b0;
      end

      // REGISTER ACCESS
      if (reg_rsp.valid) begin
        if (!reg_busy) begin
          Tb::fail("register response without an access");
        end else begin
          if (cycle - reg_issue > 4) begin
            Tb::fail($sformatf("register response %0d cycles after the access", cycle - reg_issue));
          end
          if (reg_cur < 0) begin
            reset_first_value = reg_rsp.data;
          end else begin
            reg_result[reg_cur] = reg_rsp.data;
          end
          reg_busy = 1'b0;
        end
      end else if (reg_busy && cycle - reg_issue > 8) begin
        Tb::fail($sformatf("no register response to the access at %h", reg_req.addr));
        if (reg_cur >= 0) begin
          reg_result[reg_cur] = '0;
        end
        reg_busy = 1'b0;
      end
      if (reg_req.valid) begin
        reg_req <= '0;
      end else if (!reg_busy && reg_q.size() != 0) begin
        automatic reg_op_t op = reg_q.pop_front();
        reg_req <= '{valid: 1'b1, write: op.write, addr: 14'(op.addr), be: op.be, data: op.data};
        reg_busy = 1'b1;
        reg_cur = op.id;
        reg_issue = cycle + 1;
      end
    end

    // the first cycle out of reset carries a read of C2H1 RING_SIZE
    if (reset_access) begin
      reset_access = 1'b0;
      reg_req <= '{valid: 1'b1, write: 1'b0, addr: 14'(Tb::creg(5, R_RING_SIZE)), be: 8'hff, data: '0};
      reg_busy = 1'b1;
      reg_cur = -1;
      reg_issue = cycle + 1;
    end
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_wt_dma: watchdog expired in phase %s after %0d cycles", phase, WATCHDOG_CYCLES);
    $fatal(1, "tb_wt_dma: watchdog");
  end

  // THROUGHPUT
  // Buffers start at random host addresses and H2C lengths are odd, so every channel realigns at
  // full rate. Data is checked byte for byte as in every other phase.
  task automatic run_perf(input bit [CHANS-1:0] chans, input int quota);
    longint h2c_start;
    longint c2h_start;
    longint h2c_each[4];
    longint c2h_each[4];
    longint t0;
    real h2c_gbps;
    real c2h_gbps;
    int window = 25000;
    Tb::enter("throughput");
    link.max_read = 3'd2;
    link.max_payload = 3'd1;
    latency = 250;
    desc_latency = 250;
    split256 = 1'b1;
    Tb::wr(REG_QUOTA, 64'(quota));
    Tb::start_all(10, 1'b0, 1'b1);
    for (int i = 0; i < 64; i++) begin
      for (int k = 0; k < 4; k++) begin
        if (chans[k]) begin
          Tb::post(k, (k == 0) ? 16 * $urandom_range(2048, 1024) : 32768 - 2 * $urandom_range(2048, 0) - 1,
                   1'b0, 1'b1, $urandom_range(63));
        end
      end
      for (int k = 4; k < CHANS; k++) begin
        if (chans[k]) begin
          Tb::post(k, 32768, 1'b0, 1'b0, $urandom_range(63));
        end
      end
    end
    pkt_min = 8191;
    pkt_max = 32767;
    for (int j = 0; j < 4; j++) begin
      c2h_budget[j] = -1;
      c2h_on[j] = chans[4+j];
    end
    for (int k = 0; k < CHANS; k++) begin
      Tb::doorbell(k);
    end
    Tb::wait_cycles(5000);
    h2c_start = h2c_bytes[0] + h2c_bytes[1] + h2c_bytes[2] + h2c_bytes[3];
    c2h_start = c2h_bytes[0] + c2h_bytes[1] + c2h_bytes[2] + c2h_bytes[3];
    for (int j = 0; j < 4; j++) begin
      h2c_each[j] = h2c_bytes[j];
      c2h_each[j] = c2h_bytes[j];
    end
    t0 = cycle;
    Tb::wait_cycles(window);
    for (int j = 0; j < 4; j++) begin
      $display("RESULT wt_dma throughput H2C%0d %.2f GB/s, C2H%0d %.2f GB/s", j,
               real'(h2c_bytes[j] - h2c_each[j]) / real'(cycle - t0) / 4.0, j,
               real'(c2h_bytes[j] - c2h_each[j]) / real'(cycle - t0) / 4.0);
    end
    // bytes per 4 ns cycle give GB/s at 250 MHz
    h2c_gbps = real'(h2c_bytes[0] + h2c_bytes[1] + h2c_bytes[2] + h2c_bytes[3] - h2c_start) / real'(cycle - t0) / 4.0;
    c2h_gbps = real'(c2h_bytes[0] + c2h_bytes[1] + c2h_bytes[2] + c2h_bytes[3] - c2h_start) / real'(cycle - t0) / 4.0;
    $display("RESULT wt_dma throughput channels %b, quota %0d: h2c %.2f GB/s c2h %.2f GB/s, target 6.80 GB/s (85%% of 8 GB/s)",
             chans, quota, h2c_gbps, c2h_gbps);
    if (chans[3:0] != 0) begin
      Tb::check(h2c_gbps >= 6.8, $sformatf("H2C throughput %.2f GB/s below 6.80", h2c_gbps));
    end
    if (chans[7:4] != 0) begin
      Tb::check(c2h_gbps >= 6.8, $sformatf("C2H throughput %.2f GB/s below 6.80", c2h_gbps));
    end
  endtask

  // STREAMS OF ONE FIFO PORT
  // C2H2 alone takes one packet into buffers of one length at 1 us read latency, with RQ always
  // ready and the descriptors fetched ahead. Ready must stay high from the first beat to the last.
  task automatic run_c2h_stream(input int buffer, input int bytes, input bit wb);
    longint last = 0;
    int low = 0;
    int first_low = -1;
    int taken = 0;
    longint first = -1;
    longint deadline;
    Tb::enter("C2H2 stream");
    link.max_read = 3'd2;
    link.max_payload = 3'd1;
    latency = 250;
    desc_latency = 250;
    split256 = 1'b1;
    Tb::chan_start(6, 12, 1'b0, wb);
    for (int i = 0; i <= bytes / buffer; i++) begin
      Tb::post(6, buffer, 1'b0, 1'b0, $urandom_range(63));
    end
    Tb::doorbell(6);
    Tb::wait_cycles(2000);
    pkt_min = bytes;
    pkt_max = bytes;
    c2h_budget[2] = 1;
    c2h_on[2] = 1'b1;
    deadline = cycle + 20 * bytes / 32 + 10000;
    while (taken < bytes / 32 && cycle < deadline) begin
      @(posedge clk);
      if (c2h[2].valid && c2h_ready[2]) begin
        taken++;
        last = cycle;
        if (first < 0) begin
          first = cycle;
        end
      end else if (c2h[2].valid && first >= 0) begin
        if (low == 0) begin
          first_low = taken;
        end
        low++;
      end
    end
    Tb::wait_done(8'b0100_0000, 100000);
    $display("RESULT wt_dma C2H2 stream of %0d bytes into %0d-byte buffers, WB_EN %0d: %0d cycles with ready low, the first after %0d beats, %0d beats in %0d cycles",
             bytes, buffer, wb, low, first_low, taken, last - first + 1);
    Tb::check(taken >= bytes / 32, $sformatf("C2H2 stream took %0d of %0d beats", taken, bytes / 32));
    Tb::check(low == 0, $sformatf("C2H2 stream into %0d-byte buffers: %0d cycles with ready low", buffer, low));
  endtask

  // C2H2 alone takes a long stream of 4 KB packets into short buffers at 1 us read latency. Below
  // 800 bytes the descriptor queue cannot keep up, so the rate and the cycles of ready low are
  // printed and not checked. Every byte and every write-back is checked as in the other modes.
  task automatic run_c2h_small(input int buffer, input int bytes, input bit wb);
    longint first = -1;
    longint last = 0;
    longint deadline;
    int taken = 0;
    int low = 0;
    int first_low = -1;
    int rq_busy = 0;
    int buffers = bytes / buffer;
    real gbps;
    Tb::enter("C2H2 small buffers");
    Tb::check(bytes % 4096 == 0 && 4096 % buffer == 0 && buffer % 32 == 0,
              $sformatf("stream of %0d bytes into %0d-byte buffers is not whole packets and buffers", bytes, buffer));
    link.max_read = 3'd2;
    link.max_payload = 3'd1;
    latency = 250;
    desc_latency = 250;
    split256 = 1'b1;
    Tb::chan_start(6, 12, 1'b0, wb);

    // one buffer more than the stream fills, which must stay open
    for (int i = 0; i <= buffers; i++) begin
      Tb::post(6, buffer, 1'b0, 1'b0, $urandom_range(63));
    end
    Tb::doorbell(6);
    Tb::wait_cycles(2000);

    // stream
    pkt_min = 4096;
    pkt_max = 4096;
    c2h_budget[2] = bytes / 4096;
    c2h_on[2] = 1'b1;
    deadline = cycle + 20 * bytes / 32 + 10000;
    while (taken < bytes / 32 && cycle < deadline) begin
      @(posedge clk);
      if (c2h[2].valid && c2h_ready[2]) begin
        taken++;
        last = cycle;
        if (first < 0) begin
          first = cycle;
        end
      end else if (c2h[2].valid) begin
        if (low == 0) begin
          first_low = taken;
        end
        low++;
      end
      if (first >= 0 && rq.valid && rq_ready) begin
        rq_busy++;
      end
    end

    // every byte written back, one buffer a descriptor, nothing more
    Tb::wait_done(8'b0100_0000, 100000);
    Tb::wait_cycles(500);
    Tb::check(taken == bytes / 32, $sformatf("C2H2 took %0d of %0d beats", taken, bytes / 32));
    Tb::check(posted[6].size() == 1, $sformatf("C2H2 wrote back %0d of %0d buffers, %0d expected", buffers + 1 -
                                               posted[6].size(), buffers + 1, buffers));
    Tb::expect_reg(Tb::creg(6, R_HEAD), 64'(buffers), "C2H2 HEAD after the stream");
    Tb::check_state(6, ST_RUNNING, 0, "after the stream");
    Tb::counters_check("after the stream");

    // bytes per 4 ns cycle give GB/s at 250 MHz
    gbps = (first < 0) ? 0.0 : real'(32 * taken) / real'(last - first + 1) / 4.0;
    $display("RESULT wt_dma C2H2 stream of %0d bytes in 4 KB packets into %0d %0d-byte buffers, WB_EN %0d: %.2f GB/s over the %0d cycles from the first beat taken to the last, %0d cycles with ready low under a presented beat, the first after %0d beats, RQ busy in %0d cycles",
             bytes, buffers, buffer, wb, gbps, last - first + 1, low, first_low, rq_busy);
  endtask

  // H2C1 alone reads descriptors of one length at 1 us read latency, with ready low until the
  // channel has read as far ahead as it can. From the first beat taken with ready high, the port
  // must present a beat in every cycle to the end of the stream.
  task automatic run_h2c_stream(input int len, input int descs, input int quota);
    longint last = 0;
    int idle = 0;
    int first_idle = -1;
    int taken = 0;
    int newest;
    int reads;
    longint quiet_since;
    longint first = -1;
    longint deadline;
    Tb::enter("H2C1 stream");
    link.max_read = 3'd2;
    link.max_payload = 3'd1;
    latency = 250;
    desc_latency = 250;
    split256 = 1'b1;
    Tb::wr(REG_QUOTA, 64'(quota));
    h2c_hold_low[1] = 1'b1;
    Tb::chan_start(1, 12, 1'b0, 1'b0);
    for (int i = 0; i < descs; i++) begin
      Tb::post(1, len, 1'b0, 1'b1, $urandom_range(63));
    end
    Tb::doorbell(1);
    newest = -1;
    quiet_since = cycle;
    deadline = cycle + 100000;
    while ((cycle < quiet_since + 600 || Tb::live_reads(1) != 0) && cycle < deadline) begin
      @(posedge clk);
      if (Tb::newest_read(1, 1'b0) != newest) begin
        newest = Tb::newest_read(1, 1'b0);
        quiet_since = cycle;
      end
    end
    reads = 0;
    foreach (rd[id]) begin
      if (rd[id].chan == 1 && !rd[id].desc) begin
        reads += rd[id].bytes;
      end
    end
    h2c_hold_low[1] = 1'b0;
    deadline = cycle + 20 * descs * (len + 31) / 32 + 10000;
    while (taken < descs * ((len + 31) / 32) && cycle < deadline) begin
      @(posedge clk);
      if (h2c[1].valid && h2c_ready[1]) begin
        taken++;
        last = cycle;
        if (first < 0) begin
          first = cycle;
        end
      end else if (h2c_ready[1] && first >= 0) begin
        if (idle == 0) begin
          first_idle = taken;
        end
        idle++;
      end
    end
    $display("RESULT wt_dma H2C1 stream of %0d descriptors of %0d bytes, QUOTA %0d, %0d bytes read ahead: %0d idle cycles with ready high, the first after %0d beats, %0d beats in %0d cycles",
             descs, len, quota, reads, idle, first_idle, taken, last - first + 1);
    Tb::wait_cycles(16);
    Tb::check(h2c_exp[1].size() == 0, $sformatf("H2C1 stream: %0d descriptors not sent", h2c_exp[1].size()));
    Tb::check(idle == 0, $sformatf("H2C1 stream of %0d-byte descriptors: %0d idle cycles with ready high", len, idle));
  endtask

  // C2H0 STOPPED AND RUN AGAIN
  // C2H0 runs with IRQ_EN, WB_EN and a count threshold of 1 into 192-byte buffers, IRQ set on
  // every other one, while records arrive. RUN is cleared after a few buffers, the channel goes
  // idle and runs again, round after round. Every message must follow a new write-back of a
  // descriptor with IRQ set, and there must be one message for each.
  task automatic run_irq_stop(input int rounds);
    int base_msgs;
    int base_wb;
    int cause;
    int done_at;
    int want;
    longint deadline;
    Tb::enter("C2H0 stopped and run again with IRQ_EN and WB_EN");
    // records at 40 percent of the cycles keep the IRQ buffers about 120 cycles apart, so no
    // message covers two of them
    c2h_valid_pct = 40;
    Tb::chan_start(4, 8, 1'b1, 1'b1, 1, 0);
    msg_each[4] = 1'b1;
    base_msgs = msix_msgs[4];
    base_wb = irq_wb[4];
    c2h_budget[0] = -1;
    c2h_on[0] = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < 6; i++) begin
        Tb::post(4, 192, tail[4] % 2 == 0, 1'b0);
      end
      Tb::doorbell(4);
      if (r > 0) begin
        Tb::wr(Tb::creg(4, R_CONTROL), CTL_RUN | CTL_IRQ_EN | CTL_WB_EN);
      end

      // stop a few buffers on, at a different distance from the last write-back each round
      done_at = done_idx[4];
      want = 2 + r % 3;
      deadline = cycle + 20000;
      while ((done_idx[4] - done_at + 256) % 256 < want && cycle < deadline) begin
        @(posedge clk);
      end
      Tb::check((done_idx[4] - done_at + 256) % 256 >= want,
                $sformatf("round %0d: C2H0 wrote back %0d buffers, expected %0d", r,
                          (done_idx[4] - done_at + 256) % 256, want));
      Tb::wait_cycles((r * 7) % 24);
      Tb::wr(Tb::creg(4, R_CONTROL), CTL_IRQ_EN | CTL_WB_EN);
      Tb::wait_state(4, ST_IDLE, 20000, cause);
      Tb::check(cause == 0, $sformatf("round %0d: C2H0 idle with cause %0d", r, cause));
      Tb::wait_cycles(100);
    end

    // the records left go into new buffers, the quiet log ends the last one
    c2h_budget[0] = 0;
    for (int i = 0; i < 6; i++) begin
      Tb::post(4, 192, tail[4] % 2 == 0, 1'b0);
    end
    Tb::doorbell(4);
    Tb::wr(Tb::creg(4, R_CONTROL), CTL_RUN | CTL_IRQ_EN | CTL_WB_EN);
    Tb::wait_done(8'b0001_0000, 50000);
    deadline = cycle + 5000;
    while (c2h_recs[0].size() != 0 && cycle < deadline) begin
      @(posedge clk);
    end
    Tb::check(c2h_recs[0].size() == 0, $sformatf("%0d C2H0 records not written back", c2h_recs[0].size()));
    Tb::wr(Tb::creg(4, R_CONTROL), CTL_IRQ_EN | CTL_WB_EN);
    Tb::wait_state(4, ST_IDLE, 20000, cause);
    Tb::wait_cycles(500);
    $display("RESULT wt_dma C2H0 stopped and run again %0d times: %0d vector 4 messages for %0d write-backs of IRQ descriptors",
             rounds, msix_msgs[4] - base_msgs, irq_wb[4] - base_wb);
    Tb::check(irq_wb[4] - base_wb >= rounds,
              $sformatf("only %0d write-backs of IRQ descriptors", irq_wb[4] - base_wb));
    Tb::check(msix_msgs[4] - base_msgs == irq_wb[4] - base_wb,
              $sformatf("%0d vector 4 messages for %0d write-backs of IRQ descriptors",
                        msix_msgs[4] - base_msgs, irq_wb[4] - base_wb));
    msg_each[4] = 1'b0;
    c2h_valid_pct = 100;
    Tb::counters_check("C2H0 stopped and run again");
  endtask

  // SIZE CHANGES DURING TRAFFIC
  // H2C1 and H2C2 stream 4 KB descriptors with 512-byte reads, and max_read falls to 128 bytes
  // in the middle. The reads then take the new size, apart from those formed before the change.
  task automatic run_read_size();
    int big_before = 0;
    int small_after = 0;
    Tb::enter("max_read falls while H2C1 and H2C2 stream");
    link.max_read = 3'd2;
    link.max_payload = 3'd1;
    latency = 250;
    desc_latency = 250;
    split256 = 1'b1;
    for (int k = 1; k <= 2; k++) begin
      Tb::chan_start(k, 8, 1'b0, 1'b0);
      for (int i = 0; i < 40; i++) begin
        Tb::post(k, 4096, 1'b0, 1'b1);
      end
      Tb::doorbell(k);
    end
    Tb::wait_cycles(3000);
    foreach (rd[id]) begin
      if (!rd[id].desc && rd[id].bytes == 512) begin
        big_before++;
      end
    end
    Tb::check(big_before > 8, $sformatf("%0d reads of 512 bytes before the change", big_before));
    @(negedge clk);
    link.max_read = 3'd0;
    $display("[cycle %0d] max_read set to 128 bytes", cycle);
    Tb::wait_done(8'b0000_0110, 400000);
    foreach (rd[id]) begin
      if (!rd[id].desc && rd[id].issue >= read_change_at + SIZE_GRACE && rd[id].bytes <= 128) begin
        small_after++;
      end
    end
    $display("RESULT wt_dma max_read 512 to 128 bytes while H2C1 and H2C2 stream: %0d reads of 512 bytes before, %0d of 128 bytes or less after, earlier-size reads after it H2C1 %0d H2C2 %0d",
             big_before, small_after, read_old_count[1], read_old_count[2]);
    Tb::check(small_after > 100, $sformatf("%0d reads of the new size after the change", small_after));
    Tb::counters_check("max_read fall");
  endtask

  // C2H2 and C2H3 stream 4 KB packets into 4 KB buffers with 512-byte writes, and max_payload
  // falls to 128 bytes in the middle. The writes then take the new size, apart from the data the
  // channels had already packed for their writes.
  task automatic run_write_size();
    int big_before;
    Tb::enter("max_payload falls while C2H2 and C2H3 stream");
    link.max_read = 3'd2;
    link.max_payload = 3'd2;
    latency = 250;
    desc_latency = 250;
    split256 = 1'b1;
    for (int k = 6; k <= 7; k++) begin
      Tb::chan_start(k, 8, 1'b0, 1'b1);
      for (int i = 0; i < 40; i++) begin
        Tb::post(k, 4096, 1'b0, 1'b0);
      end
      Tb::doorbell(k);
    end
    pkt_min = 4096;
    pkt_max = 4096;
    for (int j = 2; j <= 3; j++) begin
      c2h_budget[j] = 36;
      c2h_on[j] = 1'b1;
    end
    wr_big = 0;
    Tb::wait_cycles(2000);
    big_before = wr_big;
    Tb::check(big_before > 8, $sformatf("%0d writes of 512 bytes before the change", big_before));
    @(negedge clk);
    link.max_payload = 3'd0;
    $display("[cycle %0d] max_payload set to 128 bytes", cycle);
    wr_small = 0;
    Tb::wait_done(8'b1100_0000, 400000);
    $display("RESULT wt_dma max_payload 512 to 128 bytes while C2H2 and C2H3 stream: %0d writes of 512 bytes before, %0d of 128 bytes after, earlier-size writes after it C2H2 %0d (%0d bytes) C2H3 %0d (%0d bytes)",
             big_before, wr_small, write_old_count[6], write_old_bytes[6], write_old_count[7],
             write_old_bytes[7]);
    Tb::check(wr_small > 100, $sformatf("%0d data writes of 128 bytes after the change", wr_small));
    pkt_min = 1;
    pkt_max = 600;
    Tb::counters_check("max_payload fall");
  endtask

  // MAIN
  initial begin
    int seed;
    int quota;
    int buffer;
    int stream;
    int wb;
    int desc_len;
    int descs;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "full";
    end
    if (!$value$plusargs("quota=%d", quota)) begin
      quota = 16;
    end
    if (!$value$plusargs("buffer=%d", buffer)) begin
      buffer = 1024;
    end
    if (!$value$plusargs("stream=%d", stream)) begin
      stream = 65536;
    end
    if (!$value$plusargs("wb=%d", wb)) begin
      wb = 0;
    end
    if (!$value$plusargs("len=%d", desc_len)) begin
      desc_len = 1024;
    end
    if (!$value$plusargs("descs=%d", descs)) begin
      descs = 256;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    $display("tb_wt_dma: seed %0d, mode %s", seed, mode);

    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    rq_ready = 1'b0;
    rc = '0;
    credit = '0;
    link = '0;
    link.link_up = 1'b1;
    link.bus_master = 1'b1;
    link.requester_id = REQUESTER_ID;
    link.max_payload = 3'd1;
    link.max_read = 3'd2;
    link.msix_enable = 1'b1;
    link_seen = link;
    reg_req = '0;
    h2c_ready = '0;
    c2h = '0;
    err_event = 1'b0;
    for (int k = 0; k < CHANS; k++) begin
      buf_next[k] = Tb::region_base(k) + 64'h1000;
    end
    for (int j = 0; j < 4; j++) begin
      h2c_bytes[j] = 0;
      c2h_bytes[j] = 0;
    end
    Tb::model_reset();
    reset_count = 10;

    wait (!in_reset);
    Tb::wait_cycles(1);
    while (reg_busy) begin
      @(posedge clk);
    end
    Tb::check(reset_first_value == 64'h4, $sformatf("access in the first cycle out of reset read %h",
                                                    reset_first_value));
    if (mode == "perf") begin
      Tb::setup_after_reset();
      run_perf('1, 16);
    end else if (mode == "perf_h2c1") begin
      Tb::setup_after_reset();
      run_perf(8'b0000_0010, quota);
    end else if (mode == "perf_c2h2") begin
      Tb::setup_after_reset();
      run_perf(8'b0100_0000, quota);
    end else if (mode == "stream_c2h2") begin
      Tb::setup_after_reset();
      run_c2h_stream(buffer, stream, wb);
    end else if (mode == "perf_c2h2_small") begin
      Tb::setup_after_reset();
      run_c2h_small(buffer, stream, wb);
    end else if (mode == "stream_h2c1") begin
      Tb::setup_after_reset();
      run_h2c_stream(desc_len, descs, quota);
    end else if (mode == "irq_stop") begin
      Tb::setup_after_reset();
      run_irq_stop(8);
    end else if (mode == "read_size") begin
      Tb::setup_after_reset();
      run_read_size();
    end else if (mode == "write_size") begin
      Tb::setup_after_reset();
      run_write_size();
    end else begin
      Tb::test_registers();
      Tb::setup_after_reset();
      Tb::test_basic();
      Tb::test_credits();
      Tb::test_desc_error();
      Tb::test_keep_error();
      Tb::test_port_fifo();
      Tb::test_run_clear_held();
      Tb::test_keep_after_packets();
      Tb::test_m1();
      Tb::test_m2();
      Tb::test_p1();
      Tb::test_errors();
      Tb::test_timeout_isolation();
      Tb::test_abort();
      Tb::test_m3();
      Tb::test_m4();
      Tb::test_p2();
      Tb::test_p3();
      Tb::test_m5();
      Tb::test_msix();
      Tb::test_random(4);
      Tb::test_host_reset();
      Tb::setup_after_reset();
      Tb::test_basic();
      // The fault cases halt H2C1 and H2C2 inside packets, so closing beats must have been seen.
      $display("closing beats: H2C1 %0d, H2C2 %0d, H2C3 %0d", h2c_closes[1], h2c_closes[2], h2c_closes[3]);
      Tb::check(h2c_closes[1] + h2c_closes[2] + h2c_closes[3] != 0, "no closing beat after any halt");
    end

    Tb::enter("end");
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_wt_dma (%0d checks, %0d reads, %0d writes, %0d completions, %0d H2C bytes, %0d C2H bytes, seed %0d)",
               checks, rd_tlps, wr_tlps, cpl_sent, h2c_bytes[0] + h2c_bytes[1] + h2c_bytes[2] + h2c_bytes[3],
               c2h_bytes[0] + c2h_bytes[1] + c2h_bytes[2] + c2h_bytes[3], seed);
      $finish;
    end else begin
      $display("FAIL tb_wt_dma: %0d errors, first: %s", errors, first_error);
      $fatal(1, "tb_wt_dma failed");
    end
  end

endmodule
