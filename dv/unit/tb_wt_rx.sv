// Unit testbench of wt_rx: frames built byte by byte, checked against a byte-offset parser model.
module tb_wt_rx;
  import wt_pkg::*;

  localparam int LINES = 2;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    D_PASS,
    D_FILTER,
    D_HEADER,
    D_RUNT
  } decision_e;

  typedef struct {
    bit          vlan;
    logic [15:0] ethertype;          // outer type, or inner type behind the tag
    int          ip_version;
    int          ihl;
    bit          mf;
    int          frag_offset;
    bit          checksum_bad;
    int          protocol;
    logic [31:0] group;
    logic [15:0] port;
    int          udp_length_adjust;
    int          msg_version;
    int          feed_field;
    int          category;
    logic [63:0] seq;
    logic [63:0] story_id;
    int          hl_offset;
    int          hl_length;
    int          trailer;
    int          truncate_to;        // 0 keeps the whole frame
    bit          fcs_bad;
  } frame_cfg_t;

  typedef struct {
    decision_e   decision;
    int          decision_beat;
    int          hl_start;
    int          hl_end;         // exclusive
    wt_msg_hdr_t fields;
    int          hdr_beat;
  } result_t;

  typedef struct {
    bit hdr;
    logic [7:0] keep;
    bit hl_end;
    bit eof;
    bit fcs_bad;
    bit trunc;
    logic [63:0] data;
    wt_stamp_t stamp;
    wt_msg_hdr_t fields;
    wt_tod_t tod_frame;
  } exp_beat_t;

  typedef logic [WT_COUNTERS-1:0][1:0] count_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [63:0] rx_tdata = '0;
  logic [7:0] rx_tkeep = '0;
  logic rx_tvalid = 1'b0;
  logic rx_tlast = 1'b0;
  logic rx_tuser = 1'b0;
  logic rx_tready[LINES];
  wt_stamp_t cycle;
  wt_tod_t tod_sampled;
  wt_filter_t [WT_FILTERS-1:0] filter;
  wt_filter_t [WT_FILTERS-1:0] model_filter;  // the copy the frame under way is expected to use
  wt_rx_beat_t beat[LINES];
  count_t count[LINES];

  int unsigned tb_cycle = 0;

  always #1.28 clk = ~clk;

  for (genvar line = 0; line < LINES; line++) begin : g_dut
    wt_rx #(
        .LINE(line)
    ) u_rx (
        .clk(clk),
        .rst_n(rst_n),
        .rx_tdata(rx_tdata),
        .rx_tkeep(rx_tkeep),
        .rx_tvalid(rx_tvalid),
        .rx_tlast(rx_tlast),
        .rx_tuser(rx_tuser),
        .rx_tready(rx_tready[line]),
        .cycle(cycle),
        .tod_sampled(tod_sampled),
        .filter(filter),
        .beat(beat[line]),
        .count(count[line])
    );
  end

  function automatic wt_tod_t tod_of(input int unsigned c);
    return {32'(1000 + c / 50), 32'(c * 7 + 3)};
  endfunction

  assign cycle = wt_stamp_t'(tb_cycle);

  int released_edges = 0;

  always @(posedge clk) begin
    released_edges <= rst_n ? released_edges + 1 : 0;
    tod_sampled <= tod_of(tb_cycle);
    tb_cycle <= tb_cycle + 1;
  end

  // EXPECTATIONS
  exp_beat_t exp_beat[longint];
  count_t exp_count[longint];
  int errors = 0;
  int checked_beats = 0;
  int frames_sent = 0;
  int passed[LINES];
  int dropped[LINES][4];
  int counted[LINES][WT_COUNTERS];
  bit discarding = 1'b0;
  int dr9_checked = 0;
  int held_by_ready = 0;  // beats presented in the first cycle after a reset
  int directed_drops = 0;

  // Often-called functions and tasks stay out of line to keep the generated C++ small. They use
  // the testbench's own variables, which the simulator reports as impure for such a routine.
  /*verilator lint_off IMPURE*/
  function automatic longint key(input int unsigned c, input int line);
    /*verilator no_inline_task*/
    return longint'(c) * 2 + longint'(line);
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", tb_cycle, message);
  endfunction

  function automatic void add_count(input int unsigned c, input int line, input int index);
    /*verilator no_inline_task*/
    count_t value;
    value = exp_count.exists(key(c, line)) ? exp_count[key(c, line)] : '0;
    value[index] = value[index] + 2'd1;
    exp_count[key(c, line)] = value;
  endfunction

  // Drop every expectation for an output cycle after the reset point.
  function automatic void flush_after(input int unsigned c);
    /*verilator no_inline_task*/
    longint keys[$];
    foreach (exp_beat[k]) if (k >= key(c + 1, 0)) keys.push_back(k);
    foreach (keys[i]) exp_beat.delete(keys[i]);
    keys.delete();
    foreach (exp_count[k]) if (k >= key(c + 1, 0)) keys.push_back(k);
    foreach (keys[i]) exp_count.delete(keys[i]);
  endfunction

  // CHECKER
  always @(negedge clk) begin
    if (rst_n) begin
      for (int line = 0; line < LINES; line++) begin
        exp_beat_t e;
        count_t expected_count;
        wt_rx_beat_t b;
        longint k;
        b = beat[line];
        k = key(tb_cycle, line);
        if (exp_beat.exists(k)) begin
          e = exp_beat[k];
          exp_beat.delete(k);
        end else begin
          e = '{default: '0};
        end
        if (b.hdr !== e.hdr || b.keep !== e.keep || b.hl !== (e.keep != 0) || b.hl_end !== e.hl_end
            || b.eof !== e.eof || b.fcs_bad !== e.fcs_bad || b.trunc !== e.trunc) begin
          fail($sformatf(
               "line %0d flags hdr %b/%b keep %h/%h hl %b hl_end %b/%b eof %b/%b fcs %b/%b trunc %b/%b",
               line,
               b.hdr,
               e.hdr,
               b.keep,
               e.keep,
               b.hl,
               b.hl_end,
               e.hl_end,
               b.eof,
               e.eof,
               b.fcs_bad,
               e.fcs_bad,
               b.trunc,
               e.trunc
               ));
        end
        if (e.hdr || e.keep != 0 || e.eof) begin
          checked_beats++;
          if (b.stamp !== e.stamp)
            fail($sformatf("line %0d stamp %h expected %h", line, b.stamp, e.stamp));
          for (int lane = 0; lane < 8; lane++) begin
            if (e.keep[lane] && b.data[8*lane+:8] !== e.data[8*lane+:8]) begin
              fail($sformatf(
                   "line %0d data lane %0d %h expected %h",
                   line,
                   lane,
                   b.data[8*lane+:8],
                   e.data[8*lane+:8]
                   ));
            end
          end
        end
        if (e.hdr) begin
          if (b.fields !== e.fields)
            fail($sformatf("line %0d fields %p expected %p", line, b.fields, e.fields));
          if (b.tod_frame !== e.tod_frame)
            fail($sformatf("line %0d tod_frame %h expected %h", line, b.tod_frame, e.tod_frame));
        end
        expected_count = exp_count.exists(k) ? exp_count[k] : '0;
        if (exp_count.exists(k)) exp_count.delete(k);
        if (count[line] !== expected_count) begin
          fail($sformatf("line %0d count %h expected %h", line, count[line], expected_count));
        end
        for (int i = 0; i < WT_COUNTERS; i++) counted[line][i] += int'(count[line][i]);
      end
      for (int line = 0; line < LINES; line++) begin
        if (rx_tready[line] !== (released_edges > 0)) begin
          fail($sformatf(
               "line %0d tready %b, %0d edges after reset", line, rx_tready[line], released_edges));
        end
      end
    end else begin
      for (int line = 0; line < LINES; line++) begin
        if (rx_tready[line] !== 1'b0) fail("tready high in reset");
        if (beat[line] !== '0 || count[line] !== '0) fail("outputs not at reset value in reset");
      end
    end
  end

  // FILTER TABLE
  // Entries 0 to 11 are random, 12 to 15 hold duplicates and single-line entries.
  logic [31:0] groups[8];
  logic [15:0] ports [4];

  function automatic void setup_filter();
    for (int i = 0; i < 8; i++)
    groups[i] = {8'd239, 8'($urandom_range(0, 255)), 8'(i), 8'($urandom_range(1, 254))};
    for (int i = 0; i < 4; i++) ports[i] = 16'(20000 + 111 * i + $urandom_range(0, 50));
    for (int i = 0; i < WT_FILTERS; i++) begin
      filter[i].valid = 1'b1;
      filter[i].lines = 2'b11;
      filter[i].feed = wt_feed_t'(i % 4);
      filter[i].group = groups[i%8];
      filter[i].udp_port = ports[(i/2)%4];
    end
    filter[3].valid     = 1'b0;  // group 3, port 1 only through entry 11 (line 1)
    filter[11].lines    = 2'b10;
    filter[5].lines     = 2'b01;  // group 5, port 2: entry 5 on line 0, entry 13 on line 1
    filter[13].group    = groups[5];
    filter[13].udp_port = ports[2];
    filter[13].lines    = 2'b11;
    filter[13].feed     = 2'd2;
    filter[14].group    = groups[0];  // duplicate of entry 0 with another feed, never wins
    filter[14].udp_port = ports[0];
    filter[14].feed     = 2'd3;
    model_filter        = filter;
  endfunction

  // FRAME BUILDER
  function automatic int payload_bytes(input frame_cfg_t f);
    return f.hl_offset + f.hl_length + f.trailer;
  endfunction

  function automatic bytes_t build_frame(input frame_cfg_t f);
    /*verilator no_inline_task*/
    bytes_t b;
    int ip_start;
    int ip_bytes;
    int udp_length;
    int sum;
    logic [15:0] checksum;
    udp_length = 8 + payload_bytes(f) + f.udp_length_adjust;
    ip_bytes   = 4 * f.ihl;
    for (int i = 0; i < 6; i++) b.push_back(8'($urandom_range(0, 255)));
    for (int i = 0; i < 6; i++) b.push_back(8'($urandom_range(0, 255)));
    if (f.vlan) begin
      b.push_back(8'h81);
      b.push_back(8'h00);
      b.push_back(8'($urandom_range(0, 15)));
      b.push_back(8'($urandom_range(0, 255)));
    end
    b.push_back(f.ethertype[15:8]);
    b.push_back(f.ethertype[7:0]);
    ip_start = b.size();
    b.push_back(8'((f.ip_version << 4) | (f.ihl & 15)));
    b.push_back(8'h00);
    b.push_back(8'((ip_bytes + udp_length) >> 8));
    b.push_back(8'(ip_bytes + udp_length));
    b.push_back(8'($urandom_range(0, 255)));
    b.push_back(8'($urandom_range(0, 255)));
    b.push_back(8'((f.mf ? 8'h20 : 8'h00) | 8'((f.frag_offset >> 8) & 8'h1f) | ($urandom_range(0, 1
                ) ? 8'h40 : 8'h00)));
    b.push_back(8'(f.frag_offset));
    b.push_back(8'd64);
    b.push_back(8'(f.protocol));
    b.push_back(8'h00);
    b.push_back(8'h00);
    for (int i = 0; i < 4; i++) b.push_back(8'($urandom_range(0, 255)));
    for (int i = 0; i < 4; i++) b.push_back(f.group[31-8*i-:8]);
    for (int i = 20; i < ip_bytes; i++) b.push_back(8'($urandom_range(0, 255)));
    if (ip_bytes < 20) ip_bytes = 20;
    sum = 0;
    for (int i = 0; i < ip_bytes; i += 2) sum += {b[ip_start+i], b[ip_start+i+1]};
    while (sum > 16'hffff) sum = (sum & 16'hffff) + (sum >> 16);
    checksum = ~16'(sum);
    if (f.checksum_bad) checksum ^= 16'(1 << $urandom_range(0, 15));
    b[ip_start+10] = checksum[15:8];
    b[ip_start+11] = checksum[7:0];
    b.push_back(8'($urandom_range(0, 255)));
    b.push_back(8'($urandom_range(0, 255)));
    b.push_back(f.port[15:8]);
    b.push_back(f.port[7:0]);
    b.push_back(8'(udp_length >> 8));
    b.push_back(8'(udp_length));
    b.push_back(8'h00);
    b.push_back(8'h00);
    b.push_back(8'(f.msg_version));
    b.push_back(8'(f.feed_field));
    b.push_back(8'(f.category));
    b.push_back(8'($urandom_range(0, 255)));
    for (int i = 0; i < 8; i++) b.push_back(f.seq[63-8*i-:8]);
    for (int i = 0; i < 8; i++) b.push_back(f.story_id[63-8*i-:8]);
    b.push_back(8'(f.hl_offset >> 8));
    b.push_back(8'(f.hl_offset));
    b.push_back(8'(f.hl_length >> 8));
    b.push_back(8'(f.hl_length));
    for (int i = 0; i < 8; i++) b.push_back(8'($urandom_range(0, 255)));
    for (int i = 32; i < f.hl_offset; i++) b.push_back(8'($urandom_range(0, 255)));
    for (int i = 0; i < f.hl_length; i++) b.push_back(8'($urandom_range(32, 126)));
    for (int i = 0; i < f.trailer; i++) b.push_back(8'($urandom_range(0, 255)));
    if (f.truncate_to > 0 && f.truncate_to < b.size()) begin
      b = b[0:f.truncate_to-1];
    end
    return b;
  endfunction

  // REFERENCE PARSER
  // Byte offsets straight from the frame. At an early end a check counts only when the bytes it
  // reads all lie in beats before the tlast beat, and a frame is filtered only with its whole
  // UDP header. A frame with IHL below 5 has no UDP header and is no runt once its IHL byte is in.
  function automatic int be(input bytes_t b, input int position, input int bytes);
    /*verilator no_inline_task*/
    int value;
    value = 0;
    for (int i = 0; i < bytes; i++)
    value = (value << 8) | ((position + i < b.size()) ? int'(b[position+i]) : 0);
    return value;
  endfunction

  function automatic result_t model_parse(input bytes_t b, input int line);
    /*verilator no_inline_task*/
    result_t r;
    int length;
    int last_beat;
    bit vlan;
    int type_byte;
    int ip;
    int version;
    int ihl;
    bit fragment;
    int udp;
    int payload;
    int udp_length;
    logic [31:0] group;
    logic [15:0] port;
    bit match;
    int match_feed;
    int sum;
    int hl_offset;
    int hl_length;
    bit located;
    bit no_udp;
    bit filter_reason;
    bit header_reason;
    r.decision = D_RUNT;
    r.hl_start = 0;
    r.hl_end = 0;
    r.hdr_beat = 0;
    length = b.size();
    last_beat = (length - 1) / 8;
    r.decision_beat = last_beat;
    filter_reason = 0;
    header_reason = 0;
    no_udp = 0;
    located = 0;
    vlan = (13 / 8 < last_beat) && (be(b, 12, 2) == 16'h8100);
    type_byte = vlan ? 17 : 13;
    ip = vlan ? 18 : 14;
    version = be(b, ip, 1) >> 4;
    ihl = be(b, ip, 1) & 15;
    udp = ip + 4 * ihl;
    payload = udp + 8;
    r.hdr_beat = (payload + 31) / 8;
    group = 32'(be(b, ip + 16, 4));
    port = 16'(be(b, udp + 2, 2));
    match = 1'b0;
    match_feed = 0;
    for (int e = WT_FILTERS - 1; e >= 0; e--) begin
      if (model_filter[e].valid && model_filter[e].lines[line] && model_filter[e].group == group
          && model_filter[e].udp_port == port) begin
        match = 1'b1;
        match_feed = int'(model_filter[e].feed);
      end
    end
    udp_length = be(b, udp + 4, 2);
    hl_offset  = be(b, payload + 20, 2);
    hl_length  = be(b, payload + 22, 2);
    do begin
      if (type_byte >= length) break;
      if (be(b, type_byte - 1, 2) != 16'h0800) begin
        if (type_byte / 8 < last_beat) filter_reason = 1;
        break;
      end
      if (ip >= length) break;
      if (ip / 8 < last_beat && (version != 4 || ihl < 5)) header_reason = 1;
      if (ip + 9 < length && be(b, ip + 9, 1) != 17 && (ip + 9) / 8 < last_beat) filter_reason = 1;
      if (ihl < 5) begin
        no_udp = 1;
        if (ip + 9 < length && be(b, ip + 9, 1) != 17) filter_reason = 1;
        header_reason = 1;
        break;
      end
      located = (ip / 8 < last_beat);
      if (udp - 1 >= length) break;
      sum = 0;
      for (int i = 0; i < 4 * ihl; i += 2) sum += be(b, ip + i, 2);
      while (sum > 16'hffff) sum = (sum & 16'hffff) + (sum >> 16);
      fragment = ((be(b, ip + 6, 1) & 8'h3f) != 0) || (be(b, ip + 7, 1) != 0);
      if ((sum != 16'hffff || fragment) && (udp - 1) / 8 < last_beat) header_reason = 1;
      if (udp + 5 >= length) break;
      if (udp_length < 40 && (udp + 5) / 8 < last_beat) header_reason = 1;
      if (udp + 7 >= length) break;
      if (!match && (udp + 3) / 8 < last_beat) filter_reason = 1;
      if (payload >= length) break;
      if (be(b, payload, 1) != WT_MSG_VERSION && payload / 8 < last_beat) header_reason = 1;
      if (payload + 1 >= length) break;
      if (match && be(b, payload + 1, 1) != match_feed && (payload + 1) / 8 < last_beat)
        header_reason = 1;
      if (payload + 21 >= length) break;
      if (hl_offset < 32 && (payload + 21) / 8 < last_beat) header_reason = 1;
      if (payload + 23 >= length) break;
      if ((hl_length < 1 || hl_length > 256 || hl_offset + hl_length + 8 > udp_length)
          && (payload + 23) / 8 < last_beat)
        header_reason = 1;
    end while (0);
    if (filter_reason) r.decision = D_FILTER;
    else if (header_reason) r.decision = D_HEADER;
    else if (located && length >= payload + 32) r.decision = D_PASS;
    // decided at the header beat when the frame reaches it located, else at its last beat
    if (located && !no_udp && (type_byte / 8 < last_beat) && last_beat >= r.hdr_beat)
      r.decision_beat = r.hdr_beat;
    r.hl_start = payload + hl_offset;
    r.hl_end = r.hl_start + hl_length;
    r.fields.version = 8'(be(b, payload, 1));
    r.fields.feed = wt_feed_t'(match_feed);
    r.fields.category = WT_CAT_W'(be(b, payload + 2, 1));
    r.fields.seq = {32'(be(b, payload + 4, 4)), 32'(be(b, payload + 8, 4))};
    r.fields.story_id = {32'(be(b, payload + 12, 4)), 32'(be(b, payload + 16, 4))};
    r.fields.hl_offset = 16'(hl_offset);
    r.fields.hl_length = WT_HL_LEN_W'(hl_length);
    return r;
  endfunction
  // FILTER CLEARED IN MID-FRAME
  // With clear_after set, every entry turns invalid in that many cycles after a frame's first beat
  // is accepted.
  int unsigned clear_after = 0;
  longint clear_cycle = -1;

  always @(negedge clk) begin
    if (longint'(tb_cycle) == clear_cycle) begin
      for (int i = 0; i < WT_FILTERS; i++) filter[i].valid = 1'b0;
    end
  end

  // DRIVER
  task automatic idle(input int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) begin
      @(negedge clk);
      rx_tvalid = 1'b0;
      rx_tlast  = 1'b0;
      rx_tuser  = 1'b0;
      rx_tdata  = 64'($urandom()) << 32 | 64'($urandom());
      rx_tkeep  = 8'($urandom());
    end
  endtask

  task automatic line_reset(input int cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    flush_after(tb_cycle);
    rx_tvalid = 1'b0;
    #0.2 rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    discarding = 1'b1;
  endtask

  // Sends one frame; reset_beat >= 0 applies a line reset before that beat.
  task automatic send_frame(input frame_cfg_t f, input int gap_percent, input int reset_beat);
    /*verilator no_inline_task*/
    bytes_t b;
    result_t r[LINES];
    int beats;
    int unsigned first_cycle;
    bit discard;
    b = build_frame(f);
    for (int line = 0; line < LINES; line++) r[line] = model_parse(b, line);
    beats   = (b.size() + 7) / 8;
    discard = discarding;
    frames_sent++;
    for (int k = 0; k < beats; k++) begin
      int unsigned accept_cycle;
      if (k == reset_beat) begin
        line_reset(3);
        discard = 1'b1;
      end
      while ($urandom_range(0, 99) < gap_percent) idle(1);
      @(negedge clk);
      rx_tvalid = 1'b1;
      rx_tlast  = (k == beats - 1);
      rx_tuser  = (k == beats - 1) ? f.fcs_bad : 1'($urandom_range(0, 1));
      for (int lane = 0; lane < 8; lane++) begin
        rx_tkeep[lane] = (8 * k + lane < b.size());
        rx_tdata[8*lane+:8] = (8 * k + lane < b.size()) ? b[8*k+lane] : 8'($urandom_range(0, 255));
      end
      if (rx_tready[0] !== 1'b1) held_by_ready++;
      while (rx_tready[0] !== 1'b1) @(negedge clk);
      accept_cycle = tb_cycle;
      if (k == 0) first_cycle = accept_cycle;
      if (k == 0 && clear_after != 0) clear_cycle = longint'(accept_cycle + clear_after);
      if (!discard) begin
        for (int line = 0; line < LINES; line++) begin
          exp_beat_t e;
          bit in_story;
          int unsigned out_cycle;
          e = '{default: '0};
          out_cycle = accept_cycle + WT_LAT_RX;
          in_story = (r[line].decision == D_PASS) && (k >= r[line].hdr_beat);
          if (in_story) begin
            e.hdr = (k == r[line].hdr_beat);
            for (int lane = 0; lane < 8; lane++) begin
              int position;
              position = 8 * k + lane;
              e.keep[lane] = position >= r[line].hl_start && position < r[line].hl_end && position < b.size();
            end
            e.hl_end = (r[line].hl_end - 1) / 8 == k && r[line].hl_end <= b.size();
            e.eof = (k == beats - 1);
            e.fcs_bad = e.eof && f.fcs_bad;
            e.trunc = e.eof && (b.size() < r[line].hl_end);
            e.data = rx_tdata;
            e.stamp = wt_stamp_t'(accept_cycle);
            e.fields = r[line].fields;
            e.tod_frame = tod_of(first_cycle);
            if (e.hdr || e.keep != 0 || e.eof) exp_beat[key(out_cycle, line)] = e;
          end
          if (k == beats - 1) begin
            add_count(out_cycle, line, int'(WT_CNT_RX_FRAMES0) + line);
            if (f.fcs_bad) add_count(out_cycle, line, int'(WT_CNT_FCS_BAD0) + line);
          end
          if (k == r[line].decision_beat) begin
            case (r[line].decision)
              D_FILTER: add_count(out_cycle, line, int'(WT_CNT_DROP_FILTER0) + line);
              D_HEADER: add_count(out_cycle, line, int'(WT_CNT_DROP_HEADER0) + line);
              D_RUNT:   add_count(out_cycle, line, int'(WT_CNT_DROP_RUNT0) + line);
              default:  ;
            endcase
            if (r[line].decision == D_PASS) passed[line]++;
            else dropped[line][int'(r[line].decision)]++;
          end
        end
      end
    end
    if (discard) discarding = 1'b0;
    @(negedge clk);
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
  endtask

  // A dropped frame whose counter is given by the rules on both lines: the reference parser
  // must agree, and the receiver's counts must show it.
  function automatic int drop_counter(input decision_e decision, input int line);
    case (decision)
      D_FILTER: return int'(WT_CNT_DROP_FILTER0) + line;
      D_HEADER: return int'(WT_CNT_DROP_HEADER0) + line;
      default:  return int'(WT_CNT_DROP_RUNT0) + line;
    endcase
  endfunction

  task automatic send_expected(input frame_cfg_t f, input decision_e line0, input decision_e line1,
                               input string what);
    /*verilator no_inline_task*/
    bytes_t b;
    result_t r[LINES];
    int earlier[LINES][WT_COUNTERS];
    b = build_frame(f);
    for (int line = 0; line < LINES; line++) r[line] = model_parse(b, line);
    if (r[0].decision != line0 || r[1].decision != line1)
      fail($sformatf(
           "%s: parser gives %s/%s, rules give %s/%s",
           what,
           r[0].decision.name(),
           r[1].decision.name(),
           line0.name(),
           line1.name()
           ));
    earlier = counted;
    send_frame(f, 0, -1);
    idle(4);
    for (int line = 0; line < LINES; line++) begin
      decision_e want;
      want = (line == 0) ? line0 : line1;
      for (int d = int'(D_FILTER); d <= int'(D_RUNT); d++) begin
        decision_e kind;
        int c;
        kind = decision_e'(d);
        c = drop_counter(kind, line);
        if (counted[line][c] - earlier[line][c] != ((kind == want) ? 1 : 0))
          fail($sformatf(
               "%s: line %0d counted %0d in %s, expected %s",
               what,
               line,
               counted[line][c] - earlier[line][c],
               kind.name(),
               want.name()
               ));
      end
    end
    directed_drops++;
  endtask

  // FRAME CONFIGURATIONS
  function automatic frame_cfg_t good_frame(input int entry);
    /*verilator no_inline_task*/
    frame_cfg_t f;
    f.vlan = 1'($urandom_range(0, 1));
    f.ethertype = 16'h0800;
    f.ip_version = 4;
    f.ihl = ($urandom_range(0, 3) == 0) ? $urandom_range(6, 15) : 5;
    f.mf = 1'b0;
    f.frag_offset = 0;
    f.checksum_bad = 1'b0;
    f.protocol = 17;
    f.group = filter[entry].group;
    f.port = filter[entry].udp_port;
    f.udp_length_adjust = 0;
    f.msg_version = WT_MSG_VERSION;
    f.feed_field = int'(filter[entry].feed);
    f.category = $urandom_range(0, 255);
    f.seq = {32'($urandom()), 32'($urandom())};
    f.story_id = {32'($urandom()), 32'($urandom())};
    f.hl_offset = ($urandom_range(0, 2) == 0) ? $urandom_range(33, 80) : 32;
    f.hl_length = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 12) : $urandom_range(1, 256);
    f.trailer = $urandom_range(0, 16);
    f.truncate_to = 0;
    f.fcs_bad = ($urandom_range(0, 9) == 0);
    return f;
  endfunction

  function automatic int good_entry();
    int e;
    do e = $urandom_range(0, 12); while (e == 3);
    return e;
  endfunction

  function automatic int frame_length(input frame_cfg_t f);
    return (f.vlan ? 18 : 14) + 4 * f.ihl + 8 + payload_bytes(f);
  endfunction

  function automatic frame_cfg_t random_frame();
    /*verilator no_inline_task*/
    frame_cfg_t f;
    int kind;
    f = good_frame(good_entry());
    kind = $urandom_range(0, 39);
    case (kind)
      0: f.checksum_bad = 1'b1;
      1: f.mf = 1'b1;
      2: f.frag_offset = $urandom_range(1, 8191);
      3: f.ip_version = 6;
      4: f.ihl = $urandom_range(0, 4);
      5: f.protocol = 6;
      6: f.ethertype = 16'h86dd;
      7: f.group = {8'd239, 24'($urandom())};
      8: f.port = 16'($urandom_range(1, 19999));
      9: f.msg_version = 2;
      10: f.feed_field = (f.feed_field + 1) % 256;
      11: f.hl_offset = $urandom_range(0, 31);
      12: f.hl_length = 0;
      13: f.hl_length = $urandom_range(257, 300);
      14: f.udp_length_adjust = -$urandom_range(1, 8 + f.trailer);
      15, 16: f.truncate_to = $urandom_range(1, (f.vlan ? 18 : 14) + 4 * f.ihl + 8 + 32);
      17, 18:
      f.truncate_to = $urandom_range((f.vlan ? 18 : 14) + 4 * f.ihl + 8 + 32, frame_length(f));
      19: begin
        f.group = filter[11].group;
        f.port = filter[11].udp_port;
        f.feed_field = int'(filter[11].feed);
      end
      20: begin
        f.group = filter[13].group;
        f.port = filter[13].udp_port;
        f.feed_field = ($urandom_range(0, 1) != 0) ? int'(filter[13].feed) : int'(filter[5].feed);
      end
      21: f.udp_length_adjust = $urandom_range(1, 40);
      default: ;
    endcase
    // a check that fails in a frame that also ends early
    if (kind < 15 && $urandom_range(0, 2) == 0)
      f.truncate_to = $urandom_range(1, (f.vlan ? 18 : 14) + 4 * f.ihl + 8 + 40);
    return f;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_wt_rx: watchdog");
    $fatal(1);
  end

  // SEQUENCE
  initial begin
    int seed;
    frame_cfg_t f;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < LINES; i++) begin
      passed[i] = 0;
      for (int j = 0; j < 4; j++) dropped[i][j] = 0;
      for (int j = 0; j < WT_COUNTERS; j++) counted[i][j] = 0;
    end
    setup_filter();

    // Reset, then a frame presented in the first cycle after reset; it is discarded
    // through its tlast because the receiver cannot know where a frame starts.
    #0.3 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    discarding = 1'b1;
    send_frame(good_frame(0), 0, -1);
    if (passed[0] != 0) fail("frame after reset was not discarded");

    // Directed good frames: plain, tagged, options, offsets, lengths 1 and 256
    f = good_frame(0);
    f.vlan = 0;
    f.ihl = 5;
    f.hl_offset = 32;
    f.hl_length = 20;
    f.fcs_bad = 0;
    send_frame(f, 0, -1);
    f = good_frame(1);
    f.vlan = 1;
    f.ihl = 5;
    f.hl_offset = 32;
    f.hl_length = 1;
    f.fcs_bad = 0;
    send_frame(f, 0, -1);
    f = good_frame(2);
    f.vlan = 0;
    f.ihl = 15;
    f.hl_offset = 77;
    f.hl_length = 256;
    f.fcs_bad = 0;
    send_frame(f, 0, -1);
    f = good_frame(4);
    f.vlan = 1;
    f.ihl = 6;
    f.hl_offset = 40;
    f.hl_length = 256;
    f.trailer = 0;
    send_frame(f, 0, -1);
    for (int ihl = 5; ihl <= 15; ihl++) begin
      for (int tag = 0; tag < 2; tag++) begin
        f = good_frame(good_entry());
        f.ihl = ihl;
        f.vlan = 1'(tag);
        f.hl_offset = 32 + (ihl % 3);
        send_frame(f, 0, -1);
      end
    end
    idle(5);

    // Directed errors, each against a good frame
    f = good_frame(0);
    f.checksum_bad = 1;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.mf = 1;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.frag_offset = 185;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.group = 32'hefff0001;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.port = 16'd9;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.msg_version = 0;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.feed_field = 3;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.hl_offset = 31;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.hl_length = 0;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.hl_length = 257;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.udp_length_adjust = -(f.trailer + 1);
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.protocol = 6;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.ethertype = 16'h0806;
    f.hl_length = 1;
    f.truncate_to = 60;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.fcs_bad = 1;
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.fcs_bad = 1;
    f.checksum_bad = 1;
    send_frame(f, 0, -1);
    // Drop counters of frames that fail several checks, and of frames that end early. A filter
    // failure outranks a header failure, and an early end counts the checks whose fields were
    // complete in a beat before the last one.
    f = good_frame(0);
    f.vlan = 0;
    f.ihl = 5;
    f.fcs_bad = 0;
    begin
      frame_cfg_t g;
      g = f;
      g.group = 32'hefff0001;
      g.ip_version = 6;
      send_expected(g, D_FILTER, D_FILTER, "unmatched group with IPv4 version 6");
      g = f;
      g.port = 16'd9;
      g.mf = 1;
      send_expected(g, D_FILTER, D_FILTER, "unmatched port with MF");
      g = good_frame(11);
      g.vlan = 0;
      g.ihl = 5;
      g.frag_offset = 100;
      send_expected(g, D_FILTER, D_HEADER, "line without an entry with a fragment offset");
      g = f;
      g.checksum_bad = 1;
      g.port = 16'd9;
      send_expected(g, D_FILTER, D_FILTER, "bad checksum then unmatched port");
      g = f;
      g.protocol = 6;
      g.msg_version = 2;
      send_expected(g, D_FILTER, D_FILTER, "protocol then message version");
      g = f;
      g.checksum_bad = 1;
      g.truncate_to = 60;
      send_expected(g, D_HEADER, D_HEADER, "60-byte frame with a bad checksum");
      g = f;
      g.udp_length_adjust = 20 - 8 - payload_bytes(f);
      g.truncate_to = 60;
      send_expected(g, D_HEADER, D_HEADER, "60-byte frame with UDP length 20");
      g = f;
      g.port = 16'd9;
      g.truncate_to = 45;
      send_expected(g, D_FILTER, D_FILTER, "45-byte frame with an unmatched port");
      g = f;
      g.msg_version = 2;
      g.truncate_to = 52;
      send_expected(g, D_HEADER, D_HEADER, "52-byte frame with message version 2");
      g = f;
      g.hl_offset = 20;
      g.truncate_to = 66;
      send_expected(g, D_HEADER, D_HEADER, "66-byte frame with headline offset 20");
      g = f;
      g.hl_length = 0;
      g.truncate_to = 66;
      send_expected(g, D_RUNT, D_RUNT, "headline length in the last beat");
      g = f;
      g.port = 16'd9;
      g.truncate_to = 41;
      send_expected(g, D_RUNT, D_RUNT, "frame ending inside its UDP header");
      g = f;
      g.port = 16'd9;
      g.msg_version = 2;
      g.truncate_to = 40;
      send_expected(g, D_RUNT, D_RUNT, "port in the last beat");
      g = f;
      g.ip_version = 6;
      g.truncate_to = 17;
      send_expected(g, D_HEADER, D_HEADER, "17-byte frame with IPv4 version 6");
      g = f;
      g.ihl = 3;
      g.truncate_to = 15;
      send_expected(g, D_HEADER, D_HEADER, "15-byte frame with IHL 3");
      g = f;
      g.ihl = 4;
      g.protocol = 6;
      g.truncate_to = 24;
      send_expected(g, D_FILTER, D_FILTER, "24-byte frame with IHL 4 and protocol 6");
      g = f;
      g.ip_version = 5;
      g.protocol = 6;
      g.truncate_to = 24;
      send_expected(g, D_HEADER, D_HEADER, "24-byte frame with version 5 and protocol 6");
      g = f;
      g.vlan = 1;
      g.ip_version = 6;
      g.truncate_to = 25;
      send_expected(g, D_HEADER, D_HEADER, "tagged 25-byte frame with IPv4 version 6");
      g = f;
      g.vlan = 1;
      g.group = 32'hefff0001;
      g.truncate_to = 46;
      send_expected(g, D_RUNT, D_RUNT, "tagged frame with its port in the last beat");
      g = f;
      g.vlan = 1;
      g.udp_length_adjust = 20 - 8 - payload_bytes(f);
      g.truncate_to = 50;
      send_expected(g, D_HEADER, D_HEADER, "tagged frame with UDP length 20");
    end
    idle(5);

    // Runts at every length up to the header, then truncations inside the headline
    for (int cut = 1; cut < 14 + 20 + 8 + 32; cut++) begin
      f = good_frame(0);
      f.vlan = 0;
      f.ihl = 5;
      f.truncate_to = cut;
      send_frame(f, 0, -1);
    end
    for (int cut = 14 + 20 + 8 + 32; cut < 14 + 20 + 8 + 40 + 30; cut++) begin
      f = good_frame(0);
      f.vlan = 0;
      f.ihl = 5;
      f.hl_offset = 40;
      f.hl_length = 24;
      f.trailer = 4;
      f.truncate_to = cut;
      send_frame(f, 0, -1);
    end
    idle(5);

    // Line 1 only entry and the per-line split of one group
    f = good_frame(11);
    send_frame(f, 0, -1);
    f = good_frame(5);
    send_frame(f, 0, -1);
    f = good_frame(13);
    send_frame(f, 0, -1);
    f = good_frame(0);
    f.feed_field = int'(filter[0].feed);
    send_frame(f, 0, -1);

    // The filter step uses the filter of the cycle after the beat with the UDP header's last
    // byte. Cleared from that cycle the frame is dropped, cleared one cycle later it passes.
    for (int late = 0; late < 2; late++) begin
      wt_filter_t [WT_FILTERS-1:0] kept;
      int udp_last_beat;
      int passed_before;
      int filtered_before;
      kept = filter;
      f = good_frame(0);
      f.vlan = 0;
      f.ihl = 5;
      udp_last_beat = (14 + 4 * f.ihl + 7) / 8;
      if (late == 0) for (int i = 0; i < WT_FILTERS; i++) model_filter[i].valid = 1'b0;
      clear_after = udp_last_beat + 1 + late;
      passed_before = passed[0] + passed[1];
      filtered_before = dropped[0][D_FILTER] + dropped[1][D_FILTER];
      send_frame(f, 0, -1);
      if (late == 0 && dropped[0][D_FILTER] + dropped[1][D_FILTER] != filtered_before + 2)
        fail("frame not expected to drop on a filter cleared in the cycle after its UDP header");
      if (late == 1 && passed[0] + passed[1] != passed_before + 2)
        fail("frame not expected to pass on a filter cleared two cycles after its UDP header");
      idle(4);
      clear_after = 0;
      clear_cycle = -1;
      filter = kept;
      model_filter = kept;
    end

    // Reset in mid-frame at several beats; the next frame must parse
    for (int k = 0; k < 12; k++) begin
      int passed_before;
      f = good_frame(good_entry());
      f.hl_length = 100;
      send_frame(f, $urandom_range(0, 20), k);
      passed_before = passed[0] + passed[1];
      f = good_frame(good_entry());
      f.fcs_bad = 0;
      send_frame(f, 0, -1);
      if (passed[0] + passed[1] == passed_before)
        fail("DR-9: frame after the discarded one did not pass");
      else dr9_checked++;
    end
    // Reset between frames: the next frame is discarded whole
    line_reset(2);
    send_frame(good_frame(0), 0, -1);
    send_frame(good_frame(1), 0, -1);

    // Random traffic, back to back and with gaps
    for (int i = 0; i < 3000; i++) begin
      send_frame(random_frame(), (i % 3 == 0) ? 15 : 0, -1);
      if ($urandom_range(0, 199) == 0) begin
        f = random_frame();
        send_frame(f, 10, $urandom_range(0, 8));
      end
    end
    idle(10);

    // The end: every expectation must have been consumed
    if (exp_beat.num() != 0) fail($sformatf("%0d expected beats not seen", exp_beat.num()));
    if (exp_count.num() != 0) fail($sformatf("%0d expected counts not seen", exp_count.num()));
    for (int line = 0; line < LINES; line++) begin
      $display("line %0d: passed %0d filter %0d header %0d runt %0d, counted frames %0d fcs %0d",
               line, passed[line], dropped[line][D_FILTER], dropped[line][D_HEADER],
               dropped[line][D_RUNT], counted[line][int'(WT_CNT_RX_FRAMES0)+line],
               counted[line][int'(WT_CNT_FCS_BAD0)+line]);
      if (passed[line] < 100 || dropped[line][D_FILTER] < 20 || dropped[line][D_HEADER] < 20
          || dropped[line][D_RUNT] < 20)
        fail("scenario coverage too thin");
    end
    $display("frames %0d, checked beats %0d, beats held by tready %0d", frames_sent, checked_beats,
             held_by_ready);
    if (directed_drops != 20) fail($sformatf("%0d directed drop cases run", directed_drops));
    if (held_by_ready < 10 || dr9_checked != 12)
      fail("too few resets or accesses in the first cycle after reset");
    if (errors == 0) begin
      $display("PASS tb_wt_rx");
      $finish;
    end else begin
      $display("FAIL tb_wt_rx: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
