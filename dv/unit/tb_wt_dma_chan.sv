// Channel-side testbench of wt_dma against the behavioural engine and host memory.
module tb_wt_dma_chan;
  import wt_pkg::*;
  import tb_dma_host_pkg::*;

  localparam realtime HALF = 2.0ns;
  localparam int unsigned CHANS = 8;
  localparam int unsigned DIR = 4;
  localparam int unsigned WAIT_LIMIT = 400000;

  // Register map of the specification
  localparam logic [13:0] H2C_REGS = 14'h1000;
  localparam logic [13:0] C2H_REGS = 14'h1100;
  localparam logic [13:0] R_RING_BASE = 14'h00;
  localparam logic [13:0] R_RING_SIZE = 14'h08;
  localparam logic [13:0] R_TAIL = 14'h10;
  localparam logic [13:0] R_HEAD = 14'h18;
  localparam logic [13:0] R_CONTROL = 14'h20;
  localparam logic [13:0] R_STATUS = 14'h28;
  localparam logic [13:0] R_WB_ADDR = 14'h30;
  localparam logic [13:0] R_IRQ = 14'h38;
  localparam logic [13:0] G_TIMEOUT = 14'h1200;
  localparam logic [13:0] G_QUARANTINE = 14'h1208;
  localparam logic [13:0] G_TICK = 14'h1210;
  localparam logic [13:0] G_QUOTA = 14'h1218;
  localparam logic [13:0] G_ERR_IRQ = 14'h1220;
  localparam logic [13:0] MSIX_TABLE = 14'h2000;
  localparam logic [13:0] MSIX_PBA = 14'h2800;

  localparam logic [63:0] CTL_RUN = 64'h01;
  localparam logic [63:0] CTL_ABORT = 64'h02;
  localparam logic [63:0] CTL_IRQ_EN = 64'h04;
  localparam logic [63:0] CTL_WB_EN = 64'h08;
  localparam logic [63:0] CTL_CLEAR = 64'h10;

  localparam int unsigned ST_IDLE = 0;
  localparam int unsigned ST_RUNNING = 1;
  localparam int unsigned ST_HALTED = 3;

  localparam longint unsigned MSI_BASE = 64'hfee0_0000;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HALF) clk = !clk;
  end

  wt_req_beat_t rq;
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

  wt_dma dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq(rq),
      .rq_ready(1'b1),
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

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle++;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(input logic [13:0] addr, input logic [63:0] data,
                           input logic [7:0] be = 8'hff);
    int waited;
    @(posedge clk);
    #1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr = addr;
    reg_req.be = be;
    reg_req.data = data;
    @(posedge clk);
    #1;
    reg_req.valid = 1'b0;
    waited = 0;
    while (!reg_rsp.valid) begin
      waited++;
      if (waited > 4) begin
        fail($sformatf("write to %h not answered", addr));
        return;
      end
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reg_read(input logic [13:0] addr, output logic [63:0] data);
    int waited;
    @(posedge clk);
    #1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = addr;
    reg_req.be = 8'hff;
    reg_req.data = '0;
    @(posedge clk);
    #1;
    reg_req.valid = 1'b0;
    waited = 0;
    while (!reg_rsp.valid) begin
      waited++;
      if (waited > 4) begin
        fail($sformatf("read of %h not answered", addr));
        data = 'x;
        return;
      end
      @(posedge clk);
      #1;
    end
    data = reg_rsp.data;
  endtask

  task automatic expect_reg(input logic [13:0] addr, input logic [63:0] value, input string what);
    logic [63:0] got;
    reg_read(addr, got);
    if (got !== value) begin
      fail($sformatf("%s: register %h read %h, expected %h", what, addr, got, value));
    end
  endtask

  function automatic logic [13:0] chan_reg(input int c, input logic [13:0] offset);
    return ((c < DIR) ? H2C_REGS + 14'(64 * c) : C2H_REGS + 14'(64 * (c - DIR))) + offset;
  endfunction

  task automatic wait_state(input int c, input int state, input int limit = WAIT_LIMIT);
    logic [63:0] s;
    int n;
    n = 0;
    do begin
      reg_read(chan_reg(c, R_STATUS), s);
      n++;
      if (n > limit / 8) begin
        fail($sformatf("channel %0d did not reach state %0d (status %h)", c, state, s));
        return;
      end
    end while (int'(s[1:0]) != state);
  endtask

  task automatic wait_head(input int c, input int head, input int limit = WAIT_LIMIT);
    logic [63:0] h;
    int n;
    n = 0;
    do begin
      reg_read(chan_reg(c, R_HEAD), h);
      n++;
      if (n > limit / 8) begin
        fail($sformatf("channel %0d HEAD stayed at %0d, expected %0d", c, h, head));
        return;
      end
    end while (int'(h[15:0]) != head);
  endtask

  // H2C SINKS
  typedef struct {
    logic [255:0] data;
    logic [31:0] keep;
    logic last;
  } beat_t;

  beat_t h2c_expect[DIR][$];
  int h2c_ready_pct[DIR];
  longint h2c_bytes[DIR];
  logic h2c_open[DIR];  // the latest beat taken had no last
  int h2c_closes[DIR];  // closing beats taken
  logic h2c_stall[DIR];
  wt_fifo_t h2c_held[DIR];

  // A beat not taken holds in every state, and a stopped channel closes an open packet with one
  // beat of zeros, keep all ones, last and user.
  always @(negedge clk) begin
    for (int c = 0; c < DIR; c++) begin
      if (!rst_n) begin
        h2c_stall[c] = 1'b0;
        h2c_open[c]  = 1'b0;
        continue;
      end
      if (h2c_stall[c] && h2c[c] !== h2c_held[c]) begin
        fail($sformatf("H2C%0d: beat changed or withdrawn before it was taken", c));
      end
      h2c_stall[c] = h2c[c].valid && !h2c_ready[c];
      h2c_held[c]  = h2c[c];
      if (h2c[c].valid && h2c_ready[c]) begin
        beat_t e;
        if (h2c[c].user) begin
          if (h2c[c].data !== '0 || h2c[c].keep !== ((c == 0) ? 32'hff : '1) || !h2c[c].last) begin
            fail($sformatf(
                 "H2C%0d: closing beat keep %h last %b data %h",
                 c,
                 h2c[c].keep,
                 h2c[c].last,
                 h2c[c].data
                 ));
          end
          if (!h2c_open[c]) begin
            fail($sformatf("H2C%0d: closing beat with no packet open", c));
          end
          h2c_closes[c]++;
        end else if (h2c_expect[c].size() == 0) begin
          fail($sformatf("H2C%0d: unexpected beat %h", c, h2c[c].data));
        end else begin
          e = h2c_expect[c].pop_front();
          if (h2c[c].keep !== e.keep || h2c[c].last !== e.last) begin
            fail($sformatf(
                 "H2C%0d: keep %b last %b, expected keep %b last %b",
                 c,
                 h2c[c].keep,
                 h2c[c].last,
                 e.keep,
                 e.last
                 ));
          end
          for (int b = 0; b < 32; b++) begin
            if (e.keep[b] && h2c[c].data[8*b+:8] !== e.data[8*b+:8]) begin
              fail($sformatf(
                   "H2C%0d: byte %0d is %h, expected %h", c, b, h2c[c].data[8*b+:8], e.data[8*b+:8]
                   ));
              break;
            end
          end
          h2c_bytes[c] += longint'($countones(h2c[c].keep));
        end
        h2c_open[c] = !h2c[c].last;
      end
    end
  end

  always @(posedge clk) begin
    #1;
    for (int c = 0; c < DIR; c++) begin
      h2c_ready[c] = ($urandom_range(99, 0) < h2c_ready_pct[c]);
    end
  end

  // C2H SOURCES
  wt_fifo_t c2h_queue[DIR][$];
  int c2h_valid_pct[DIR];
  logic [DIR-1:0] c2h_taken;
  longint c2h_bytes[DIR];

  always @(negedge clk) begin
    for (int c = 0; c < DIR; c++) begin
      c2h_taken[c] = rst_n && c2h[c].valid && c2h_ready[c];
      if (c2h_taken[c]) begin
        c2h_bytes[c] += longint'($countones(c2h[c].keep));
      end
    end
  end

  always @(posedge clk) begin
    #1;
    for (int c = 0; c < DIR; c++) begin
      if (c2h_taken[c]) begin
        void'(c2h_queue[c].pop_front());
        c2h[c].valid = 1'b0;
      end
      if (!c2h[c].valid && c2h_queue[c].size() > 0 && $urandom_range(
              99, 0
          ) < c2h_valid_pct[c]) begin
        c2h[c] = c2h_queue[c][0];
        c2h[c].valid = 1'b1;
      end
    end
  end

  // HOST MEMORY LAYOUT
  function automatic longint unsigned ring_addr(input int c);
    return 64'h0000_0001_0000_0000 + longint'(c) * 64'h10000;
  endfunction

  function automatic longint unsigned buffer_region(input int c);
    return 64'h0000_0002_0000_0000 + longint'(c) * 64'h100_0000;
  endfunction

  function automatic void put_desc(input int c, input int index, input longint unsigned addr,
                                   input int len, input logic irq, input logic eop);
    write_word(ring_addr(c) + longint'(16 * index), addr);
    write_word(ring_addr(c) + longint'(16 * index + 8), {30'd0, eop, irq, 32'(len)});
  endfunction

  task automatic start_ring(input int c, input int size_log2, input int tail,
                            input logic [63:0] control, input longint unsigned wb_addr = 0);
    reg_write(chan_reg(c, R_RING_BASE), ring_addr(c));
    reg_write(chan_reg(c, R_RING_SIZE), 64'(size_log2));
    reg_write(chan_reg(c, R_WB_ADDR), wb_addr);
    reg_write(chan_reg(c, R_CONTROL), control);
    reg_write(chan_reg(c, R_TAIL), 64'(tail));
  endtask

  // Expected H2C beats of one descriptor, 8 bytes on H2C0 and 32 on the others
  function automatic void expect_h2c(input int c, input longint unsigned addr, input int len,
                                     input logic eop);
    int width = (c == 0) ? 8 : 32;
    for (int off = 0; off < len; off += width) begin
      beat_t e;
      int n;
      n = (len - off < width) ? len - off : width;
      e.data = '0;
      for (int b = 0; b < n; b++) begin
        e.data[8*b+:8] = read_byte(addr + longint'(off + b));
      end
      e.keep = 32'((33'd1 << n) - 33'd1);
      e.last = eop && (off + width >= len);
      h2c_expect[c].push_back(e);
    end
  endfunction

  function automatic void fill_random(input longint unsigned addr, input int len);
    for (int i = 0; i < len; i++) begin
      write_byte(addr + longint'(i), 8'($urandom));
    end
  endfunction

  // Builds an H2C ring of random descriptors and returns the number placed.
  function automatic int build_h2c(input int c, input int count, input int min_len,
                                   input int max_len, input logic aligned);
    longint unsigned next;
    next = buffer_region(c);
    for (int i = 0; i < count; i++) begin
      int len;
      longint unsigned addr;
      logic eop;
      len = $urandom_range(max_len, min_len);
      if (c == 0) begin
        len = (len + 15) / 16 * 16;
      end
      addr = aligned ? next : next + longint'($urandom_range(63, 0));
      eop  = (i == count - 1) || ($urandom_range(2, 0) == 0);
      fill_random(addr, len);
      put_desc(c, i, addr, len, (i % 3) == 1, eop);
      expect_h2c(c, addr, len, eop);
      next = (addr + longint'(len) + 64'd4095) & ~64'd4095;
      next += longint'(64 * $urandom_range(3, 0));
    end
    return count;
  endfunction

  // C2H model: the buffers that the spec says the traffic closes
  typedef struct {
    int bytes;
    logic eop;
    logic user;
    logic [7:0] data[$];
  } closed_t;

  closed_t c2h_model[DIR][$];
  longint unsigned c2h_buf_addr[DIR][$];
  int c2h_buf_len[DIR][$];
  int c2h_open_fill[DIR];
  logic [7:0] c2h_open_data[DIR][$];

  function automatic void model_close(input int c, input logic eop, input logic user);
    closed_t b;
    b.bytes = c2h_open_fill[c];
    b.eop   = eop;
    b.user  = user;
    b.data  = c2h_open_data[c];
    c2h_model[c].push_back(b);
    c2h_open_fill[c] = 0;
    c2h_open_data[c].delete();
  endfunction

  // Places one record (C2H0, C2H1) or one beat (C2H2, C2H3) and queues its beats.
  function automatic void model_unit(input int c, input logic [7:0] bytes[$], input logic last,
                                     input logic user);
    int len;
    int index;
    index = c2h_model[c].size();
    if (index + 1 >= c2h_buf_len[c].size()) begin
      return;
    end
    len = c2h_buf_len[c][index];
    if (c < 2 && c2h_open_fill[c] + bytes.size() > len) begin
      model_close(c, 1'b0, 1'b0);
      index++;
      len = c2h_buf_len[c][index];
    end
    foreach (bytes[i]) begin
      c2h_open_data[c].push_back(bytes[i]);
    end
    c2h_open_fill[c] += bytes.size();
    if (c2h_open_fill[c] == len || (c >= 2 && last)) begin
      model_close(c, c >= 2 && last, c >= 2 && last && user);
    end
  endfunction

  function automatic void queue_bytes(input int c, input logic [7:0] bytes[$], input logic user);
    int width = (c < 2) ? 8 : 32;
    for (int off = 0; off < bytes.size(); off += width) begin
      wt_fifo_t s;
      int n;
      n = (bytes.size() - off < width) ? bytes.size() - off : width;
      s = '0;
      for (int b = 0; b < n; b++) begin
        s.data[8*b+:8] = bytes[off+b];
      end
      s.keep = 32'((33'd1 << n) - 33'd1);
      s.last = (off + width >= bytes.size());
      s.user = s.last && user;
      c2h_queue[c].push_back(s);
    end
  endfunction

  function automatic void c2h_traffic(input int c, input int records, input int min_packet,
                                      input int max_packet);
    for (int u = 0; u < records; u++) begin
      logic [7:0] bytes[$];
      logic user;
      int len;
      user = 1'b0;
      if (c == 0) begin
        len = 64;
      end else if (c == 1) begin
        len = 32 * $urandom_range(8, 1);
      end else begin
        len  = $urandom_range(max_packet, min_packet);
        user = $urandom_range(1, 0);
      end
      for (int i = 0; i < len; i++) begin
        bytes.push_back(8'($urandom));
      end
      if (c == 1) begin
        bytes[1] = {2'b00, 5'(len / 32), bytes[1][0]};
      end
      queue_bytes(c, bytes, user);
      if (c < 2) begin
        model_unit(c, bytes, 1'b1, 1'b0);
      end else begin
        for (int off = 0; off < len; off += 32) begin
          logic [7:0] part[$];
          for (int b = off; b < len && b < off + 32; b++) begin
            part.push_back(bytes[b]);
          end
          model_unit(c, part, off + 32 >= len, user);
        end
      end
    end
  endfunction

  function automatic void build_c2h_ring(input int c, input int count, input int min_len,
                                         input int max_len);
    longint unsigned next;
    next = buffer_region(DIR + c);
    c2h_buf_addr[c].delete();
    c2h_buf_len[c].delete();
    c2h_model[c].delete();
    c2h_open_fill[c] = 0;
    c2h_open_data[c].delete();
    for (int i = 0; i < count; i++) begin
      int len;
      // C2H0 and C2H1 buffers are a multiple of 8 bytes, C2H2 and C2H3 buffers of 32, at any address
      len = (c < 2) ? $urandom_range(max_len, min_len) / 8 * 8 : $urandom_range(max_len, min_len) / 32 * 32;
      put_desc(DIR + c, i, next, len, (i % 2) == 0, 1'b0);
      c2h_buf_addr[c].push_back(next);
      c2h_buf_len[c].push_back(len);
      next = (next + longint'(len) + 64'd4095) & ~64'd4095;
      next += longint'($urandom_range(255, 0));
    end
  endfunction

  task automatic check_c2h(input int c, input int buffers);
    for (int i = 0; i < buffers; i++) begin
      logic [63:0] status;
      logic [63:0] expected;
      closed_t b;
      b = c2h_model[c][i];
      status = read_word(ring_addr(DIR + c) + longint'(16 * i + 8));
      expected = {29'd0, b.user, b.eop, 1'b1, 32'(b.bytes)};
      if (status !== expected) begin
        fail($sformatf("C2H%0d buffer %0d: status %h, expected %h", c, i, status, expected));
      end
      for (int k = 0; k < b.bytes; k++) begin
        if (read_byte(c2h_buf_addr[c][i] + longint'(k)) !== b.data[k]) begin
          fail($sformatf(
               "C2H%0d buffer %0d byte %0d: %h, expected %h",
               c,
               i,
               k,
               read_byte(
                   c2h_buf_addr[c][i] + longint'(k)
               ),
               b.data[k]
               ));
          break;
        end
      end
    end
  endtask

  // RESET
  task automatic reset_all();
    rst_n = 1'b0;
    reg_req = '0;
    err_event = 1'b0;
    rc = '0;
    credit = '1;
    link = '0;
    link.link_up = 1'b1;
    link.bus_master = 1'b1;
    link.requester_id = 16'h0100;
    link.max_payload = 3'd1;
    link.max_read = 3'd2;
    link.msix_enable = 1'b1;
    link.msix_mask = 1'b0;
    mem.delete();
    write_log.delete();
    read_latency = 250;
    latency_spread = 0;
    fail_chan = -1;
    for (int c = 0; c < DIR; c++) begin
      h2c_expect[c].delete();
      h2c_ready_pct[c] = 100;
      h2c_bytes[c] = 0;
      c2h_queue[c].delete();
      c2h_valid_pct[c] = 100;
      c2h_bytes[c] = 0;
      c2h[c] = '0;
    end
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_h2c_empty(input int c);
    int n;
    n = 0;
    while (h2c_expect[c].size() != 0) begin
      @(posedge clk);
      n++;
      if (n > WAIT_LIMIT) begin
        fail($sformatf("H2C%0d: %0d beats never arrived", c, h2c_expect[c].size()));
        return;
      end
    end
  endtask

  // After a halt: the port gives the beat it held and the closing beat, then stays idle. The
  // beats of the halted stream that never came are forgotten.
  task automatic h2c_settle(input int c);
    int quiet;
    quiet = 0;
    for (int n = 0; n < WAIT_LIMIT && quiet < 100; n++) begin
      @(posedge clk);
      quiet = h2c[c].valid ? 0 : quiet + 1;
    end
    if (quiet < 100) begin
      fail($sformatf("H2C%0d: port still busy after the halt", c));
    end
    if (h2c_open[c]) begin
      fail($sformatf("H2C%0d: packet left open after the halt", c));
    end
    h2c_expect[c].delete();
  endtask

  task automatic wait_c2h_sent(input int c);
    int n;
    n = 0;
    while (c2h_queue[c].size() != 0) begin
      @(posedge clk);
      n++;
      if (n > WAIT_LIMIT) begin
        fail($sformatf("C2H%0d: %0d beats never taken", c, c2h_queue[c].size()));
        return;
      end
    end
  endtask

  function automatic int msi_count(input int vector);
    int n;
    n = 0;
    foreach (write_log[i]) begin
      if (write_log[i].source == 8 && write_log[i].addr == MSI_BASE + longint'(16 * vector)) begin
        n++;
        if (write_log[i].first_dword !== 32'(32'h100 + vector)) begin
          fail($sformatf("MSI-X data %h for vector %0d", write_log[i].first_dword, vector));
        end
      end
    end
    return n;
  endfunction

  // Every message of a channel's vector follows on RQ the head write-backs of the IRQ
  // descriptors it signals (H2C descriptors 1, 4, 7 and so on, C2H buffers 0, 2, 4 and so on).
  function automatic void check_msix_order(input int k, input longint unsigned wb_addr);
    int head;
    int covered;
    int msgs;
    head = 0;
    msgs = 0;
    foreach (write_log[i]) begin
      if (write_log[i].source == k && write_log[i].addr == wb_addr) begin
        head = int'(write_log[i].first_dword[15:0]);
      end
      if (write_log[i].source == 8 && write_log[i].addr == MSI_BASE + longint'(16 * k)) begin
        msgs++;
        covered = 0;
        for (int d = 0; d < head; d++) begin
          covered += ((k < DIR) ? (d % 3 == 1) : (d % 2 == 0)) ? 1 : 0;
        end
        if (covered < msgs) begin
          fail($sformatf(
               "vector %0d: message %0d on RQ before the head write-back of its event", k, msgs));
        end
      end
    end
  endfunction

  task automatic program_msix();
    for (int v = 0; v < 9; v++) begin
      reg_write(MSIX_TABLE + 14'(16 * v), MSI_BASE + longint'(16 * v));
      reg_write(MSIX_TABLE + 14'(16 * v + 8), 64'(32'h100 + v));
    end
  endtask

  // PHASE 1: REGISTERS
  task automatic phase_registers();
    logic [63:0] v;
    $display("phase: registers");
    reset_all();
    expect_reg(chan_reg(0, R_RING_SIZE), 64'd4, "RING_SIZE reset");
    expect_reg(chan_reg(7, R_IRQ), 64'd1, "IRQ reset");
    expect_reg(chan_reg(5, R_STATUS), 64'd0, "STATUS reset");
    expect_reg(G_TIMEOUT, 64'd50, "TIMEOUT reset");
    expect_reg(G_QUARANTINE, 64'd4, "QUARANTINE reset");
    expect_reg(G_TICK, 64'd250, "TICK reset");
    expect_reg(G_QUOTA, 64'd16, "QUOTA reset");
    expect_reg(G_ERR_IRQ, 64'd1, "ERR_IRQ reset");
    expect_reg(MSIX_TABLE + 14'h18, 64'h0000_0001_0000_0000, "vector 1 control reset");
    expect_reg(MSIX_PBA, 64'd0, "PBA reset");
    reg_write(chan_reg(2, R_RING_SIZE), 64'd2);
    expect_reg(chan_reg(2, R_RING_SIZE), 64'd4, "RING_SIZE below 4");
    reg_write(chan_reg(6, R_RING_SIZE), 64'd11);
    expect_reg(chan_reg(6, R_RING_SIZE), 64'd11, "RING_SIZE");
    reg_write(chan_reg(3, R_RING_BASE), 64'h1234_5678_9abc_def7);
    expect_reg(chan_reg(3, R_RING_BASE), 64'h1234_5678_9abc_dec0, "RING_BASE low bits");
    reg_write(chan_reg(3, R_RING_BASE), 64'h0000_0000_5555_5555, 8'hf0);
    expect_reg(chan_reg(3, R_RING_BASE), 64'h0000_0000_9abc_dec0, "RING_BASE high dword");
    reg_write(chan_reg(4, R_WB_ADDR), 64'hffff_0000_0000_00ff);
    expect_reg(chan_reg(4, R_WB_ADDR), 64'hffff_0000_0000_00f8, "WB_ADDR low bits");
    reg_write(chan_reg(1, R_CONTROL), CTL_ABORT | CTL_CLEAR | CTL_IRQ_EN | CTL_WB_EN);
    expect_reg(chan_reg(1, R_CONTROL), CTL_IRQ_EN | CTL_WB_EN, "CONTROL write-one bits");
    wait_state(1, ST_HALTED);
    expect_reg(chan_reg(1, R_STATUS), 64'h103, "abort from idle");
    reg_write(chan_reg(1, R_CONTROL), CTL_CLEAR);
    expect_reg(chan_reg(1, R_STATUS), 64'h0, "clear");
    reg_write(chan_reg(6, R_HEAD), 64'd9);
    expect_reg(chan_reg(6, R_HEAD), 64'd9, "HEAD write when idle");
    reg_write(G_QUOTA, 64'd32);
    expect_reg(G_QUOTA, 64'd32, "QUOTA");
    reg_write(G_ERR_IRQ, 64'h1_0003_0002);
    expect_reg(G_ERR_IRQ, 64'h1_0003_0002, "ERR_IRQ");
    reg_write(MSIX_TABLE + 14'h80, 64'h0000_0012_3456_789b);
    expect_reg(MSIX_TABLE + 14'h80, 64'h0000_0012_3456_7898, "MSI-X address");
    reg_write(MSIX_TABLE + 14'h88, 64'h0000_0000_cafe_f00d, 8'h0f);
    expect_reg(MSIX_TABLE + 14'h88, 64'h0000_0001_cafe_f00d, "MSI-X data, mask kept");
    expect_reg(MSIX_TABLE + 14'h90, 64'd0, "past the table");
    reg_write(G_TIMEOUT, 64'hffff_0077);
    expect_reg(G_TIMEOUT, 64'h77, "TIMEOUT width");
    reg_write(G_QUARANTINE, 64'h1ff);
    expect_reg(G_QUARANTINE, 64'hff, "QUARANTINE width");
    reg_write(G_TICK, 64'd0);
    repeat (5) @(posedge clk);
    reg_write(G_TICK, 64'h7ff);
    expect_reg(G_TICK, 64'h3ff, "TICK width");

    // upper dword alone leaves registers that live in the lower dword unchanged
    reg_write(chan_reg(2, R_TAIL), 64'h5_0000_0005, 8'hf0);
    reg_write(chan_reg(2, R_RING_SIZE), 64'h9_0000_0009, 8'hf0);
    reg_write(chan_reg(2, R_CONTROL), 64'h1f_0000_001f, 8'hf0);
    reg_write(chan_reg(2, R_IRQ), 64'h7_0000_0007, 8'hf0);
    reg_write(chan_reg(2, R_HEAD), 64'h3_0000_0003, 8'hf0);
    expect_reg(chan_reg(2, R_TAIL), 64'd0, "TAIL upper dword");
    expect_reg(chan_reg(2, R_RING_SIZE), 64'd4, "RING_SIZE upper dword");
    expect_reg(chan_reg(2, R_CONTROL), 64'd0, "CONTROL upper dword");
    expect_reg(chan_reg(2, R_IRQ), 64'd1, "IRQ upper dword");
    expect_reg(chan_reg(2, R_HEAD), 64'd0, "HEAD upper dword");
    expect_reg(chan_reg(2, R_STATUS), 64'd0, "no command from the upper dword");
    reg_write(G_TIMEOUT, 64'h5_0000_0005, 8'hf0);
    reg_write(G_QUARANTINE, 64'h5_0000_0005, 8'hf0);
    reg_write(G_TICK, 64'h5_0000_0005, 8'hf0);
    reg_write(G_QUOTA, 64'h5_0000_0005, 8'hf0);
    expect_reg(G_TIMEOUT, 64'h77, "TIMEOUT upper dword");
    expect_reg(G_QUARANTINE, 64'hff, "QUARANTINE upper dword");
    expect_reg(G_TICK, 64'h3ff, "TICK upper dword");
    expect_reg(G_QUOTA, 64'd32, "QUOTA upper dword");
    reg_write(MSIX_TABLE + 14'h40, 64'h1111_2222_3333_4444, 8'h0f);
    reg_write(MSIX_TABLE + 14'h40, 64'h5555_6666_7777_8888, 8'hf0);
    expect_reg(MSIX_TABLE + 14'h40, 64'h5555_6666_3333_4444, "MSI-X address by dwords");
    reg_write(MSIX_TABLE + 14'h48, 64'h0000_0000_9999_aaaa, 8'hf0);
    expect_reg(MSIX_TABLE + 14'h48, 64'h0000_0000_0000_0000, "MSI-X unmask alone");
    // the halt of H2C1 above, with IRQ_EN set, waits behind the reset mask of entry 1
    reg_write(MSIX_PBA, 64'h1ff);
    expect_reg(MSIX_PBA, 64'h2, "PBA read-only, H2C1 halt pending");
    expect_reg(14'h1300, 64'd0, "unmapped");
    expect_reg(14'h1248, 64'd0, "past the globals");
    reg_read(14'h3000 - 14'd8, v);
    if (v !== 64'd0) begin
      fail("top of the MSI-X space not zero");
    end
  endtask

  // PHASE 2: ALL CHANNELS WITH BACKPRESSURE
  task automatic phase_traffic();
    int h2c_count[DIR];
    $display("phase: traffic on all channels");
    reset_all();
    latency_spread = 200;
    program_msix();
    for (int c = 0; c < DIR; c++) begin
      h2c_ready_pct[c] = 40 + 15 * c;
      c2h_valid_pct[c] = 30 + 20 * c;
      h2c_count[c] = build_h2c(c, 24, (c == 0) ? 16 : 1, (c == 1) ? 40 : 1500, c == 3);
      build_c2h_ring(c, 30, 256, (c == 2) ? 700 : 1200);
    end
    link.max_read = 3'd1;  // 256-byte reads
    link.max_payload = 3'd0;  // 128-byte writes
    reg_write(chan_reg(DIR, R_IRQ), 64'h03e8_0001);
    // C2H1 ends a quiet buffer after 2 us rather than 1 us. With 1 us a tick that falls in a
    // two-cycle gap of its source at a record boundary may end the buffer early, which the model
    // of this phase does not place.
    reg_write(chan_reg(DIR + 1, R_IRQ), 64'h0002_0001);
    for (int c = 0; c < DIR; c++) begin
      reg_write(chan_reg(c, R_IRQ), 64'd1);
      start_ring(c, 5, h2c_count[c], CTL_RUN | CTL_IRQ_EN | CTL_WB_EN,
                 64'h0000_0003_0000_0000 + longint'(64 * c));
      start_ring(DIR + c, 5, 30, CTL_RUN | CTL_IRQ_EN | CTL_WB_EN,
                 64'h0000_0003_0000_0000 + longint'(64 * (DIR + c)));
    end
    for (int c = 0; c < DIR; c++) begin
      c2h_traffic(c, (c < 2) ? 60 : 20, 1, 500);
    end
    for (int c = 0; c < DIR; c++) begin
      wait_h2c_empty(c);
      wait_head(c, h2c_count[c]);
    end
    for (int c = 0; c < DIR; c++) begin
      wait_c2h_sent(c);
      // C2H1 ends its last buffer once the log is quiet for 1 us, C2H0 waits 1000 us
      if (c == 1 && c2h_open_fill[c] != 0) begin
        model_close(c, 1'b0, 1'b0);
      end
      wait_head(DIR + c, c2h_model[c].size());
    end
    repeat (300) @(posedge clk);
    for (int c = 0; c < DIR; c++) begin
      check_c2h(c, c2h_model[c].size());
      if (read_word(64'h0000_0003_0000_0000 + longint'(64 * c)) != 64'(h2c_count[c])) begin
        fail($sformatf(
             "H2C%0d head write-back %0d", c, read_word(64'h0000_0003_0000_0000 + longint'(64 * c))
             ));
      end
      if (read_word(
              64'h0000_0003_0000_0000 + longint'(64 * (DIR + c))
          ) != 64'(c2h_model[c].size())) begin
        fail($sformatf(
             "C2H%0d head write-back %0d",
             c,
             read_word(
                 64'h0000_0003_0000_0000 + longint'(64 * (DIR + c))
             )
             ));
      end
      expect_reg(chan_reg(c, R_STATUS), 64'(ST_RUNNING), "H2C still running");
    end
    for (int v = 0; v < 8; v++) begin
      if (msi_count(v) == 0) begin
        fail($sformatf("no MSI-X message for vector %0d", v));
      end
    end
    if (msi_count(8) != 0) begin
      fail("message on vector 8 without events");
    end
    for (int k = 0; k < CHANS; k++) begin
      check_msix_order(k, 64'h0000_0003_0000_0000 + longint'(64 * k));
    end

    // RUN cleared: the open buffer of C2H0 and C2H2 closes and the channels go idle
    for (int c = 0; c < DIR; c += 2) begin
      int closed;
      closed = c2h_model[c].size();
      if (c2h_open_fill[c] != 0) begin
        model_close(c, 1'b0, 1'b0);
      end
      reg_write(chan_reg(DIR + c, R_CONTROL), 64'd0);
      wait_state(DIR + c, ST_IDLE);
      expect_reg(chan_reg(DIR + c, R_HEAD), 64'(c2h_model[c].size()), "HEAD after RUN cleared");
      check_c2h(c, c2h_model[c].size());
      if (closed == c2h_model[c].size()) begin
        $display("note: C2H%0d had no open buffer at the stop", c);
      end
    end
    reg_write(chan_reg(1, R_CONTROL), 64'd0);
    wait_state(1, ST_IDLE);
  endtask

  // PHASE 3: MSI-X COALESCING, MASK AND PENDING BITS
  task automatic phase_msix();
    logic [63:0] v;
    $display("phase: MSI-X");
    reset_all();
    program_msix();
    reg_write(G_ERR_IRQ, 64'h1_0000_0003);  // enable, count 3, no time
    for (int i = 0; i < 7; i++) begin
      @(posedge clk);
      #1;
      err_event = 1'b1;
      @(posedge clk);
      #1;
      err_event = 1'b0;
      repeat (20) @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (msi_count(8) != 2) begin
      fail($sformatf("vector 8 sent %0d messages for 7 events at a count of 3", msi_count(8)));
    end
    // the seventh event goes out once the count threshold drops to 1
    reg_write(G_ERR_IRQ, 64'h1_0000_0001);
    repeat (20) @(posedge clk);
    if (msi_count(8) != 3) begin
      fail($sformatf("count threshold 1: %0d messages, expected 3", msi_count(8)));
    end
    // time threshold of 2 us with a count that is never reached
    reg_write(G_ERR_IRQ, 64'h1_0002_0064);
    @(posedge clk);
    #1;
    err_event = 1'b1;
    @(posedge clk);
    #1;
    err_event = 1'b0;
    repeat (240) @(posedge clk);
    if (msi_count(8) != 3) begin
      fail("time threshold fired early");
    end
    repeat (320) @(posedge clk);
    if (msi_count(8) != 4) begin
      fail($sformatf("time threshold: %0d messages, expected 4", msi_count(8)));
    end
    // masked entry: pending bit set, sent on unmask
    reg_write(MSIX_TABLE + 14'h88, 64'h0000_0001_0000_0108);
    reg_write(G_ERR_IRQ, 64'h1_0000_0001);
    @(posedge clk);
    #1;
    err_event = 1'b1;
    @(posedge clk);
    #1;
    err_event = 1'b0;
    repeat (20) @(posedge clk);
    expect_reg(MSIX_PBA, 64'h100, "PBA while masked");
    if (msi_count(8) != 4) begin
      fail("message sent while masked");
    end
    link.msix_mask = 1'b1;
    reg_write(MSIX_TABLE + 14'h88, 64'h0000_0000_0000_0108);
    repeat (20) @(posedge clk);
    if (msi_count(8) != 4) begin
      fail("message sent under the function mask");
    end
    link.msix_mask = 1'b0;
    repeat (20) @(posedge clk);
    expect_reg(MSIX_PBA, 64'h0, "PBA after the send");
    if (msi_count(8) != 5) begin
      fail("pending message not sent after unmask");
    end
    // disabled vector counts nothing into a message
    reg_write(G_ERR_IRQ, 64'h0_0000_0001);
    @(posedge clk);
    #1;
    err_event = 1'b1;
    @(posedge clk);
    #1;
    err_event = 1'b0;
    repeat (30) @(posedge clk);
    reg_read(MSIX_PBA, v);
    if (v != 0 || msi_count(8) != 5) begin
      fail("disabled vector became pending");
    end
  endtask

  // PHASE 4: ABORT, COMPLETION ERROR AND DESCRIPTOR ERRORS
  task automatic phase_errors();
    int n3;
    logic [63:0] s;
    $display("phase: abort and errors");
    reset_all();
    program_msix();
    void'(build_h2c(2, 30, 2000, 4000, 1'b1));
    n3 = build_h2c(3, 12, 100, 3000, 1'b0);
    void'(build_h2c(1, 30, 2000, 4000, 1'b1));
    h2c_ready_pct[2] = 100;
    h2c_ready_pct[3] = 70;
    start_ring(2, 5, 30, CTL_RUN | CTL_IRQ_EN);
    start_ring(3, 5, n3, CTL_RUN);
    start_ring(1, 5, 30, CTL_RUN | CTL_IRQ_EN);
    repeat (1500) @(posedge clk);

    // abort H2C2 in mid-traffic, read data in flight must drain first
    fail_chan = 1;
    reg_write(chan_reg(2, R_CONTROL), CTL_ABORT | CTL_RUN | CTL_IRQ_EN);
    reg_read(chan_reg(2, R_STATUS), s);
    if (s[1:0] != 2'd2 && s[1:0] != 2'd3) begin
      fail($sformatf("H2C2 status %h right after abort", s));
    end
    wait_state(2, ST_HALTED);
    expect_reg(chan_reg(2, R_STATUS), 64'h103, "H2C2 halted by abort");
    if (dut.u_engine.chan_tags[2] != 0) begin
      fail("H2C2 halted with reads in flight");
    end
    wait_state(1, ST_HALTED);
    expect_reg(chan_reg(1, R_STATUS), 64'h203, "H2C1 halted by completion error");
    h2c_settle(2);
    h2c_settle(1);
    wait_h2c_empty(3);
    wait_head(3, n3);
    repeat (100) @(posedge clk);
    if (msi_count(2) == 0 || msi_count(1) == 0) begin
      fail("halt raised no interrupt");
    end

    // clear and reuse H2C2
    reg_write(chan_reg(2, R_CONTROL), CTL_CLEAR);
    expect_reg(chan_reg(2, R_STATUS), 64'h0, "H2C2 cleared");

    // ABORT while RUN is being cleared ends in halted with cause 1
    read_latency = 1000;
    reg_write(chan_reg(2, R_HEAD), 64'd0);
    void'(build_h2c(2, 6, 3000, 4000, 1'b1));
    start_ring(2, 5, 6, CTL_RUN);
    repeat (1300) @(posedge clk);
    reg_write(chan_reg(2, R_CONTROL), 64'd0);
    reg_read(chan_reg(2, R_STATUS), s);
    if (s[1:0] != 2'd2) begin
      fail($sformatf("H2C2 status %h after RUN cleared with reads in flight", s));
    end
    reg_write(chan_reg(2, R_CONTROL), CTL_ABORT);
    wait_state(2, ST_HALTED);
    expect_reg(chan_reg(2, R_STATUS), 64'h103, "H2C2 aborted while draining");
    h2c_settle(2);
    read_latency = 250;
    reg_write(chan_reg(2, R_CONTROL), CTL_CLEAR);

    // H2C0 length not a multiple of 16, no data reaches the loader
    put_desc(0, 0, buffer_region(0), 24, 1'b0, 1'b1);
    fill_random(buffer_region(0), 64);
    start_ring(0, 4, 1, CTL_RUN);
    wait_state(0, ST_HALTED);
    expect_reg(chan_reg(0, R_STATUS), 64'h703, "H2C0 descriptor error");
    expect_reg(chan_reg(0, R_HEAD), 64'h0, "H2C0 HEAD after the descriptor error");
    if (h2c_bytes[0] != 0) begin
      fail("H2C0 sent data of a bad descriptor");
    end

    // C2H2 buffer length not a multiple of 32 bytes
    put_desc(6, 0, buffer_region(6) + 8, 264, 1'b0, 1'b0);
    start_ring(6, 4, 1, CTL_RUN);
    c2h[2] = '0;
    c2h_queue[2].push_back('{valid: 1'b1, data: 256'h1, keep: '1, last: 1'b1, user: 1'b0});
    wait_state(6, ST_HALTED);
    expect_reg(chan_reg(6, R_STATUS), 64'h703, "C2H2 descriptor error");
    c2h_queue[2].delete();

    // C2H3 beats whose keep breaks the port rule: taken, nothing written, halted with cause 8
    begin
      logic [31:0] bad_keep[3] = '{32'h0000_0000, 32'h0000_ff0f, 32'h0000_ffff};
      logic bad_last[3] = '{1'b1, 1'b1, 1'b0};
      for (int k = 0; k < 3; k++) begin
        put_desc(7, 0, buffer_region(7) + 64'(4096 * k) + 5, 256, 1'b0, 1'b0);
        fill_random(buffer_region(7) + 64'(4096 * k), 300);
        begin
          logic [7:0] prior[$];
          for (int i = 0; i < 300; i++) begin
            prior.push_back(read_byte(buffer_region(7) + 64'(4096 * k) + longint'(i)));
          end
          if (k == 0) begin
            start_ring(7, 4, 1, CTL_RUN);
          end else begin
            reg_write(chan_reg(7, R_CONTROL), CTL_CLEAR);
            wait_state(7, ST_IDLE);
            reg_write(chan_reg(7, R_HEAD), 64'h0);
            reg_write(chan_reg(7, R_TAIL), 64'h0);
            reg_write(chan_reg(7, R_CONTROL), CTL_RUN);
            reg_write(chan_reg(7, R_TAIL), 64'h1);
          end
          c2h[3] = '0;
          c2h_queue[3].push_back('{valid: 1'b1, data: {8{32'h1234_5678}}, keep: '1, last: 1'b0, user: 1'b0});
          c2h_queue[3].push_back('{valid: 1'b1, data: {8{32'h9abc_def0}}, keep: bad_keep[k], last: bad_last[k],
                                   user: 1'b0});
          wait_state(7, ST_HALTED);
          expect_reg(chan_reg(7, R_STATUS), 64'h803, $sformatf("C2H3 keep %h last %0d", bad_keep[k], bad_last[k]));
          if (c2h_queue[3].size() != 0) begin
            fail($sformatf("C2H3 keep %h: bad beat not taken", bad_keep[k]));
          end
          if (read_word(ring_addr(7) + 8) != 64'd256) begin
            fail($sformatf("C2H3 keep %h: buffer written back", bad_keep[k]));
          end
          for (int i = 0; i < 300; i++) begin
            if (read_byte(buffer_region(7) + 64'(4096 * k) + longint'(i)) != prior[i]) begin
              fail($sformatf("C2H3 keep %h: buffer byte %0d written", bad_keep[k], i));
              break;
            end
          end
          c2h_queue[3].delete();
        end
      end
      reg_write(chan_reg(7, R_CONTROL), CTL_CLEAR);
      wait_state(7, ST_IDLE);
    end

    // C2H0 buffer smaller than a record
    put_desc(4, 0, buffer_region(4), 32, 1'b0, 1'b0);
    start_ring(4, 4, 1, CTL_RUN);
    begin
      logic [7:0] record[$];
      for (int i = 0; i < 64; i++) begin
        record.push_back(8'(i));
      end
      queue_bytes(0, record, 1'b0);
    end
    wait_state(4, ST_HALTED);
    expect_reg(chan_reg(4, R_STATUS), 64'h703, "C2H0 buffer below one record");
    if (c2h_queue[0].size() == 0) begin
      fail("C2H0 took the whole record before its descriptor error");
    end

    // after CLEAR the rest of the half-taken record is dropped, and new records fill the buffer
    put_desc(4, 0, buffer_region(4), 128, 1'b0, 1'b0);
    begin
      logic [7:0] record[$];
      for (int r = 0; r < 2; r++) begin
        record.delete();
        for (int i = 0; i < 64; i++) begin
          record.push_back(8'(8'h80 + 64 * r + i));
        end
        queue_bytes(0, record, 1'b0);
      end
    end
    reg_write(chan_reg(4, R_CONTROL), CTL_CLEAR | CTL_RUN);
    wait_head(4, 1);
    if (read_word(ring_addr(4) + 8) != 64'h1_0000_0080) begin
      fail($sformatf("C2H0 after restart: status %h", read_word(ring_addr(4) + 8)));
    end
    for (int i = 0; i < 128; i++) begin
      if (read_byte(buffer_region(4) + longint'(i)) != 8'(8'h80 + i)) begin
        fail($sformatf(
             "C2H0 after restart: byte %0d is %h", i, read_byte(buffer_region(4) + longint'(i))));
        break;
      end
    end
    c2h_queue[0].delete();
  endtask

  // PHASE 5: THROUGHPUT, ALL CHANNELS AT ONCE WITH 1 US READ LATENCY
  task automatic phase_throughput();
    longint start_cycle;
    longint h2c_start;
    longint c2h_start;
    longint h2c_total;
    longint c2h_total;
    real h2c_rate;
    real c2h_rate;
    localparam int WINDOW = 10000;
    $display("phase: throughput");
    reset_all();
    link.max_read = 3'd2;
    link.max_payload = 3'd1;
    for (int c = 0; c < DIR; c++) begin
      void'(build_h2c(c, 60, 4096, 4096, 1'b1));
      build_c2h_ring(c, 60, 4096, 4096);
    end
    for (int c = 0; c < DIR; c++) begin
      start_ring(c, 6, 60, CTL_RUN);
      start_ring(DIR + c, 6, 60, CTL_RUN);
      c2h_traffic(c, (c == 0) ? 2000 : ((c == 1) ? 800 : 58), 4096, 4096);
    end
    repeat (3000) @(posedge clk);
    h2c_start = 0;
    c2h_start = 0;
    for (int c = 0; c < DIR; c++) begin
      h2c_start += h2c_bytes[c];
      c2h_start += c2h_bytes[c];
    end
    start_cycle = cycle;
    repeat (WINDOW) @(posedge clk);
    h2c_total = -h2c_start;
    c2h_total = -c2h_start;
    for (int c = 0; c < DIR; c++) begin
      h2c_total += h2c_bytes[c];
      c2h_total += c2h_bytes[c];
    end
    h2c_rate = real'(h2c_total) / (real'(cycle - start_cycle) * 4.0);
    c2h_rate = real'(c2h_total) / (real'(cycle - start_cycle) * 4.0);
    $display("throughput: H2C %0.2f GB/s, C2H %0.2f GB/s over %0d cycles (target 6.80 each)",
             h2c_rate, c2h_rate, cycle - start_cycle);
    if (h2c_rate < 6.8 || c2h_rate < 6.8) begin
      fail("throughput below 85% of 8 GB/s");
    end
  endtask

  // PHASE 6: HOST RESET IN MID-TRAFFIC AND AN ACCESS IN THE FIRST CYCLE AFTER IT
  task automatic phase_reset();
    int n1;
    logic [63:0] v;
    int waited;
    $display("phase: host reset in mid-traffic");
    reset_all();
    n1 = build_h2c(1, 20, 500, 3000, 1'b0);
    build_c2h_ring(2, 20, 256, 1024);
    start_ring(1, 5, n1, CTL_RUN | CTL_WB_EN, 64'h0000_0003_0000_0000);
    start_ring(6, 5, 20, CTL_RUN);
    c2h_traffic(2, 10, 1, 600);
    repeat (800) @(posedge clk);
    #1;
    rst_n = 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (h2c != '0 || c2h_ready != '0) begin
        fail("H2C beat or C2H ready during the host reset");
      end
    end
    for (int c = 0; c < DIR; c++) begin
      h2c_expect[c].delete();
      c2h_queue[c].delete();
      c2h[c] = '0;
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = chan_reg(1, R_STATUS);
    reg_req.be = 8'hff;
    @(posedge clk);
    #1;
    reg_req.valid = 1'b0;
    waited = 0;
    while (!reg_rsp.valid && waited < 5) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (!reg_rsp.valid || reg_rsp.data != 64'd0) begin
      fail($sformatf("first access after the reset: valid %b data %h", reg_rsp.valid, reg_rsp.data
           ));
    end
    expect_reg(chan_reg(1, R_HEAD), 64'd0, "HEAD after the host reset");
    expect_reg(chan_reg(1, R_CONTROL), 64'd0, "CONTROL after the host reset");
    expect_reg(chan_reg(6, R_RING_SIZE), 64'd4, "RING_SIZE after the host reset");

    // the channels run again from new rings, with 128-byte reads and 512-byte writes
    link.max_read = 3'd0;
    link.max_payload = 3'd2;
    h2c_bytes[1] = 0;
    n1 = build_h2c(1, 8, 100, 2000, 1'b0);
    start_ring(1, 4, n1, CTL_RUN);
    build_c2h_ring(2, 16, 1024, 4096);
    start_ring(6, 5, 16, CTL_RUN);
    c2h_traffic(2, 6, 500, 3000);
    wait_h2c_empty(1);
    wait_head(1, n1);
    wait_c2h_sent(2);
    wait_head(6, c2h_model[2].size());
    check_c2h(2, c2h_model[2].size());
  endtask

  // PHASE 7: A QUIET EVENT LOG ENDS ITS BUFFER AFTER THE IRQ TIME THRESHOLD
  task automatic phase_quiet_log();
    longint sent_at;
    longint done_at;
    logic [63:0] h;
    $display("phase: quiet log");
    reset_all();
    build_c2h_ring(1, 4, 1024, 1024);
    reg_write(chan_reg(DIR + 1, R_IRQ), 64'h0003_0001);
    start_ring(DIR + 1, 4, 4, CTL_RUN);
    c2h_traffic(1, 3, 1, 1);
    wait_c2h_sent(1);
    sent_at = cycle;
    model_close(1, 1'b0, 1'b0);
    do begin
      reg_read(chan_reg(DIR + 1, R_HEAD), h);
    end while (h[15:0] == 16'd0 && cycle < sent_at + 5000);
    done_at = cycle;
    if (done_at - sent_at < 2 * 250 || done_at - sent_at > 3 * 250 + 100) begin
      fail($sformatf(
           "quiet log: buffer ended %0d cycles after the last beat, expected 2 to 3 us",
           done_at - sent_at
           ));
    end
    repeat (50) @(posedge clk);
    check_c2h(1, 1);
  endtask

  // A beat held on the port of a stopped channel stays through the drain, the halt and CLEAR.
  // Once taken, an open packet is closed, and the next run's data follows only then.
  task automatic phase_hold();
    $display("phase: hold rule");
    reset_all();
    for (int c = 0; c < 2; c++) begin
      int n;
      int closes;
      wt_fifo_t seen;
      n = build_h2c(c, 4, 2000, 4000, 1'b1);
      start_ring(c, 5, n, CTL_RUN);
      while (!(h2c[c].valid && h2c_ready[c])) begin
        @(posedge clk);
      end
      repeat (20) @(posedge clk);
      h2c_ready_pct[c] = 0;
      repeat (5) @(posedge clk);
      @(negedge clk);
      seen = h2c[c];
      if (!seen.valid) begin
        fail($sformatf("H2C%0d: no beat held with ready low", c));
      end
      closes = h2c_closes[c];
      reg_write(chan_reg(c, R_CONTROL), CTL_ABORT | CTL_RUN);
      wait_state(c, ST_HALTED);
      reg_write(chan_reg(c, R_CONTROL), CTL_CLEAR);
      wait_state(c, ST_IDLE);
      repeat (20) @(posedge clk);
      @(negedge clk);
      if (h2c[c] !== seen) begin
        fail($sformatf("H2C%0d: held beat not kept through the halt and CLEAR", c));
      end
      h2c_ready_pct[c] = 100;
      h2c_settle(c);
      if (h2c_closes[c] != closes + ((seen.last || seen.user) ? 0 : 1)) begin
        fail($sformatf(
             "H2C%0d: %0d closing beats after a held beat with last %0d",
             c,
             h2c_closes[c] - closes,
             seen.last
             ));
      end
      reg_write(chan_reg(c, R_HEAD), 64'd0);
      reg_write(chan_reg(c, R_TAIL), 64'd0);
      n = build_h2c(c, 3, 16, 600, 1'b0);
      start_ring(c, 5, n, CTL_RUN);
      wait_h2c_empty(c);
      wait_head(c, n);
    end
  endtask

  initial begin
    phase_registers();
    phase_traffic();
    phase_msix();
    phase_errors();
    phase_hold();
    phase_throughput();
    phase_reset();
    phase_quiet_log();
    if (errors == 0) begin
      $display("PASS tb_wt_dma_chan");
    end else begin
      $display("FAIL tb_wt_dma_chan: %0d errors", errors);
    end
    $finish;
  end

endmodule
