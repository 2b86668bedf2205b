// Unit testbench of wt_dma_engine: reads, split and reordered completions, errors, timeouts and writes.
module tb_wt_dma_engine;
  import wt_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int CHANS = WT_DMA_CHANS;
  localparam int SOURCES = WT_DMA_SOURCES;
  localparam int CREDIT_RETURN = 24;  // cycles until the controller returns a credit

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wt_req_beat_t rq;
  logic rq_ready = 1'b1;
  wt_cpl_beat_t rc;
  logic rc_ready;
  wt_credit_t credit;
  wt_link_t link;
  wt_dma_cfg_t cfg;
  wt_dma_stat_t stat;
  wt_dma_rd_req_t [CHANS-1:0] rd_req = '0;
  logic [CHANS-1:0] rd_grant;
  wt_dma_rd_data_t rd_data;
  wt_dma_wr_req_t [SOURCES-1:0] wr_req = '0;
  logic [SOURCES-1:0] wr_grant;
  wt_dma_wr_beat_t [SOURCES-1:0] wr_beat;
  logic [SOURCES-1:0] wr_pop;
  logic [CHANS-1:0] chan_stop = '0;
  wt_dma_err_t [CHANS-1:0] chan_err;
  logic [CHANS-1:0][5:0] chan_tags;
  logic [CHANS-1:0] chan_drained;

  always #2 clk = ~clk;

  wt_dma_engine u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq(rq),
      .rq_ready(rq_ready),
      .rc(rc),
      .rc_ready(rc_ready),
      .credit(credit),
      .link(link),
      .cfg(cfg),
      .stat(stat),
      .rd_req(rd_req),
      .rd_grant(rd_grant),
      .rd_data(rd_data),
      .wr_req(wr_req),
      .wr_grant(wr_grant),
      .wr_beat(wr_beat),
      .wr_pop(wr_pop),
      .chan_stop(chan_stop),
      .chan_err(chan_err),
      .chan_tags(chan_tags),
      .chan_drained(chan_drained)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Often-called tasks stay out of line to keep the generated C++ small. They use the
  // testbench's own variables, which the simulator reports as impure for such a task.
  /*verilator lint_off IMPURE*/
  task automatic check(input bit ok, input string what);
    /*verilator no_inline_task*/
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // HOST MEMORY
  function automatic logic [7:0] mem_byte(input logic [63:0] a);
    return 8'(a[7:0] ^ a[15:8] ^ (a[23:16] * 8'd3) ^ 8'h5a);
  endfunction

  // CREDITS
  // The controller's own level drops at the acceptance, and the level on the port follows two
  // edges later, which is the latest the credit rule allows. The DMA unit registers the port
  // once more before the engine, so the engine sees the level three edges late.
  int level_ph = 64;
  int level_pd = 1024;
  int level_nph = 32;
  int shown_ph = 64;
  int shown_pd = 1024;
  int shown_nph = 32;
  int late_ph = 64;
  int late_pd = 1024;
  int late_nph = 32;
  int seen_ph = 64;
  int seen_pd = 1024;
  int seen_nph = 32;

  assign credit.posted_hdr = 8'(seen_ph);
  assign credit.posted_data = 12'(seen_pd);
  assign credit.nonposted_hdr = 8'(seen_nph);

  task automatic give_back(input int ph, input int pd, input int nph);
    /*verilator no_inline_task*/
    repeat (CREDIT_RETURN) @(posedge clk);
    level_ph += ph;
    level_pd += pd;
    level_nph += nph;
  endtask

  always @(posedge clk) begin
    shown_ph  <= level_ph;
    shown_pd  <= level_pd;
    shown_nph <= level_nph;
    late_ph   <= shown_ph;
    late_pd   <= shown_pd;
    late_nph  <= shown_nph;
    seen_ph   <= late_ph;
    seen_pd   <= late_pd;
    seen_nph  <= late_nph;
  end

  // RQ MONITOR
  logic [7:0] mrd_tag[logic [63:0]];
  wt_req_hdr_t mrd_hdr[logic [63:0]];
  int mrd_count = 0;
  int mrd_cycle[$];
  int mwr_count = 0;
  int wr_done[SOURCES];
  int wr_expect_dwords[SOURCES][$];
  logic [63:0] wr_expect_addr[SOURCES][$];
  int wr_cur_src = -1;
  int wr_cur_dword = 0;
  int wr_cur_total = 0;

  function automatic logic [31:0] wr_word(input int s, input int w, input int d);
    return {8'(w), 4'(s), 20'(d)};
  endfunction

  always @(posedge clk) begin
    if (rst_n && rq.valid && rq_ready) begin
      if (rq.sop && (rq.hdr.kind == WT_TLP_MRD)) begin
        check(rq.eop, "MRd longer than one beat");
        check(level_nph >= 1, "MRd sent without a non-posted credit");
        level_nph -= 1;
        fork
          give_back(0, 0, 1);
        join_none
        check(!mrd_tag.exists(rq.hdr.addr), "two MRd of one address in flight");
        mrd_tag[rq.hdr.addr] = rq.hdr.tag;
        mrd_hdr[rq.hdr.addr] = rq.hdr;
        mrd_cycle.push_back(cycle);
        check(rq.hdr.requester_id == link.requester_id, "MRd requester ID");
        mrd_count++;
      end else if (rq.sop && (rq.hdr.kind == WT_TLP_MWR)) begin
        int src;
        int data_units;
        src = -1;
        for (int s = 0; s < SOURCES; s++) begin
          if ((src < 0) && (wr_expect_addr[s].size() != 0) && (wr_expect_addr[s][0] == rq.hdr.addr)) begin
            src = s;
          end
        end
        check(src >= 0, $sformatf("unexpected MWr at %h", rq.hdr.addr));
        data_units = (int'(rq.hdr.dwords) + 3) / 4;
        check((level_ph >= 1) && (level_pd >= data_units), "MWr sent without posted credits");
        level_ph -= 1;
        level_pd -= data_units;
        fork
          give_back(1, data_units, 0);
        join_none
        if (src >= 0) begin
          check(int'(rq.hdr.dwords) == wr_expect_dwords[src][0], "MWr length");
          wr_cur_src   = src;
          wr_cur_dword = 0;
          wr_cur_total = int'(rq.hdr.dwords);
        end
        mwr_count++;
      end
      if (!rq.sop || (rq.hdr.kind == WT_TLP_MWR)) begin
        check(wr_cur_src >= 0, "RQ payload beat outside a write");
        if (wr_cur_src >= 0) begin
          for (int k = 0; k < 8; k++) begin
            if (wr_cur_dword + k < wr_cur_total) begin
              check(rq.dw_keep[k], "MWr dword not kept");
              check(rq.data[32*k+:32] == wr_word(wr_cur_src, wr_done[wr_cur_src], wr_cur_dword + k),
                    $sformatf("MWr payload of source %0d dword %0d", wr_cur_src, wr_cur_dword + k));
            end
          end
          wr_cur_dword += 8;
          check(rq.eop == (wr_cur_dword >= wr_cur_total), "MWr eop");
          if (rq.eop) begin
            void'(wr_expect_addr[wr_cur_src].pop_front());
            void'(wr_expect_dwords[wr_cur_src].pop_front());
            wr_done[wr_cur_src]++;
            wr_cur_src = -1;
          end
        end
      end
    end
  end

  // WRITE SOURCES
  int src_dwords[SOURCES];
  int src_beat  [SOURCES];
  int src_count [SOURCES];

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      wr_beat[s] = '0;
      for (int k = 0; k < 8; k++) begin
        if (src_beat[s] * 8 + k < src_dwords[s]) begin
          wr_beat[s].dw_keep[k] = 1'b1;
          wr_beat[s].data[32*k+:32] = wr_word(s, src_count[s], src_beat[s] * 8 + k);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (wr_pop[s]) begin
        src_beat[s] <= src_beat[s] + 1;
      end
    end
  end

  task automatic do_write(input int s, input logic [63:0] addr, input int dwords);
    /*verilator no_inline_task*/
    @(negedge clk);
    src_dwords[s] = dwords;
    src_beat[s]   = 0;
    wr_expect_addr[s].push_back(addr);
    wr_expect_dwords[s].push_back(dwords);
    wr_req[s].valid = 1'b1;
    wr_req[s].addr = addr;
    wr_req[s].dwords = 11'(dwords);
    wr_req[s].first_be = 4'hf;
    wr_req[s].last_be = (dwords == 1) ? 4'h0 : 4'hf;
    do @(posedge clk); while (!wr_grant[s]);
    @(negedge clk);
    wr_req[s] = '0;
    while (src_beat[s] * 8 < dwords) @(negedge clk);
    src_count[s]++;
  endtask

  // READ DATA MONITOR
  typedef struct {
    logic [63:0] addr;
    int bytes;
    bit desc;
  } read_t;

  read_t expect_q[CHANS][$];
  int beat_no[CHANS];
  int delivered[CHANS];
  int delivered_beats = 0;
  int last_beat_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && rd_data.valid) begin
      int c;
      c = int'(rd_data.chan);
      delivered_beats++;
      last_beat_cycle = cycle;
      if (expect_q[c].size() == 0) begin
        check(1'b0, $sformatf("data delivered to channel %0d with no read expected", c));
      end else begin
        read_t r;
        logic [63:0] block;
        logic [63:0] last_block;
        r = expect_q[c][0];
        block = (r.addr & ~64'd31) + 64'(32 * beat_no[c]);
        last_block = (r.addr + 64'(r.bytes - 1)) & ~64'd31;
        check(rd_data.first == (beat_no[c] == 0), $sformatf("first flag, channel %0d", c));
        check(rd_data.last == (block == last_block), $sformatf("last flag, channel %0d", c));
        check(rd_data.desc == r.desc, "desc flag");
        for (int i = 0; i < 32; i++) begin
          logic [63:0] a;
          bit in_read;
          a = block + 64'(i);
          in_read = (a >= r.addr) && (a < r.addr + 64'(r.bytes));
          check(rd_data.keep[i] == in_read, $sformatf(
                "keep byte %0d of %h, channel %0d", i, block, c));
          if (in_read) begin
            check(rd_data.data[8*i+:8] == mem_byte(a), $sformatf("data at %h, channel %0d", a, c));
          end
        end
        beat_no[c]++;
        if (rd_data.last) begin
          void'(expect_q[c].pop_front());
          beat_no[c] = 0;
          delivered[c]++;
        end
      end
    end
  end

  // ERROR MONITOR
  int err_count[CHANS];
  wt_dma_cause_e err_last[CHANS];

  always @(posedge clk) begin
    for (int c = 0; c < CHANS; c++) begin
      if (rst_n && chan_err[c].valid) begin
        err_count[c]++;
        err_last[c] = chan_err[c].cause;
      end
    end
  end

  // Deferred timeouts seen, for the P2 sweep
  int deferred_seen = 0;

  always @(posedge clk) begin
    for (int i = 0; i < WT_DMA_TAGS; i++) begin
      if (rst_n && (u_dut.u_tags.entry_q[i].state == 2'd1) && (u_dut.u_tags.entry_q[i].timer == '0) &&
          u_dut.u_tags.defer[i]) begin
        deferred_seen++;
      end
    end
  end

  // HOST SIDE
  // Issue a read on channel c and return its tag.
  task automatic do_read(input int c, input logic [63:0] addr, input int bytes, input bit deliver,
                         output logic [7:0] tag);
    /*verilator no_inline_task*/
    logic [63:0] key;
    @(negedge clk);
    rd_req[c].valid = 1'b1;
    rd_req[c].addr  = addr;
    rd_req[c].bytes = 10'(bytes);
    rd_req[c].desc  = addr[12];
    do @(posedge clk); while (!rd_grant[c]);
    if (deliver) begin
      read_t r;
      r.addr  = addr;
      r.bytes = bytes;
      r.desc  = addr[12];
      expect_q[c].push_back(r);
    end
    @(negedge clk);
    rd_req[c] = '0;
    key = {addr[63:2], 2'b00};
    while (!mrd_tag.exists(key)) @(negedge clk);
    tag = mrd_tag[key];
    mrd_tag.delete(key);
    check_mrd(mrd_hdr[key], addr, bytes);
  endtask

  // MRd length and byte enables of a read of bytes at addr
  task automatic check_mrd(input wt_req_hdr_t h, input logic [63:0] addr, input int bytes);
    /*verilator no_inline_task*/
    int dwords;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int last;
    last = int'(addr[1:0]) + bytes - 1;
    dwords = last / 4 + 1;
    first_be = 4'b1111 << addr[1:0];
    last_be = 4'b1111 >> (3 - last % 4);
    if (dwords == 1) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
    check(
        h.kind == WT_TLP_MRD && h.addr == {addr[63:2], 2'b00} && int'(h.dwords) == dwords &&
          h.first_be == first_be && h.last_be == last_be,
        $sformatf(
        "MRd header for %0d bytes at %h: dwords %0d, be %b/%b",
        bytes,
        addr,
        h.dwords,
        h.first_be,
        h.last_be
        ));
  endtask

  // Completion beats wait in a queue and go out one a cycle, so completions pushed together
  // arrive back to back.
  wt_cpl_beat_t rc_q[$];

  bit rc_gaps = 1'b0;  // idle cycles between beats, also inside a completion

  always @(negedge clk) begin
    if (rc_gaps && ($urandom_range(0, 3) == 0)) begin
      rc = '0;
    end else if (rc_q.size() != 0) begin
      rc = rc_q.pop_front();
    end else begin
      rc = '0;
    end
  end

  // Send one completion; UR and CA carry no data.
  task automatic send_cpl(input logic [7:0] tag, input logic [63:0] first, input int byte_count,
                          input int len, input wt_cpl_status_e status, input bit poison,
                          input int dwords_override);
    /*verilator no_inline_task*/
    int dwords;
    int beats;
    logic [63:0] dword_addr;
    dwords = (status == WT_CPL_SC) ? (int'(first[1:0]) + len + 3) / 4 : 0;
    if (dwords_override >= 0) dwords = dwords_override;
    beats = (dwords + 7) / 8;
    if (beats == 0) beats = 1;
    dword_addr = first & ~64'd3;
    for (int b = 0; b < beats; b++) begin
      wt_cpl_beat_t beat;
      beat = '0;
      beat.valid = 1'b1;
      beat.sop = b == 0;
      beat.eop = b == beats - 1;
      if (b == 0) begin
        beat.hdr.status = status;
        beat.hdr.byte_count = 13'(byte_count);
        beat.hdr.lower_addr = first[6:0];
        beat.hdr.dwords = 11'(dwords);
        beat.hdr.requester_id = link.requester_id;
        beat.hdr.tag = tag;
        beat.hdr.poisoned = poison;
      end
      for (int k = 0; k < 8; k++) begin
        if (b * 8 + k < dwords) begin
          beat.dw_keep[k] = 1'b1;
          for (int i = 0; i < 4; i++) begin
            beat.data[32*k+8*i+:8] = mem_byte(dword_addr + 64'(4 * (b * 8 + k) + i));
          end
        end
      end
      rc_q.push_back(beat);
    end
    rc_drain();
  endtask

  task automatic rc_drain();
    while (rc_q.size() != 0) @(posedge clk);
  endtask

  // Part of a read from offset off, len bytes
  task automatic send_part(input logic [7:0] tag, input logic [63:0] addr, input int bytes,
                           input int off, input int len);
    /*verilator no_inline_task*/
    send_cpl(tag, addr + 64'(off), bytes - off, len, WT_CPL_SC, 1'b0, -1);
  endtask

  // Whole read in parts cut at rcb-byte boundaries
  task automatic send_split(input logic [7:0] tag, input logic [63:0] addr, input int bytes,
                            input int rcb);
    /*verilator no_inline_task*/
    int off;
    off = 0;
    while (off < bytes) begin
      int len;
      len = rcb - int'((addr + 64'(off)) % 64'(rcb));
      if (off + len > bytes) len = bytes - off;
      send_part(tag, addr, bytes, off, len);
      off += len;
    end
    rc_drain();
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_delivered(input int c, input int n);
    /*verilator no_inline_task*/
    int guard;
    guard = 0;
    while ((delivered[c] < n) && (guard < 2000)) begin
      @(posedge clk);
      guard++;
    end
    check(delivered[c] >= n, $sformatf(
          "channel %0d delivered %0d reads, expected %0d", c, delivered[c], n));
  endtask

  task automatic clear_channel(input int c);
    /*verilator no_inline_task*/
    @(negedge clk);
    chan_stop[c] = 1'b1;
    idle(3);
    @(negedge clk);
    chan_stop[c] = 1'b0;
    idle(2);
  endtask

  task automatic set_timing(input int tick, input int timeout, input int quarantine);
    /*verilator no_inline_task*/
    @(negedge clk);
    cfg.tick = 10'(tick);
    cfg.timeout = 16'(timeout);
    cfg.quarantine = 8'(quarantine);
    idle(4);
  endtask

  // CASES
  task automatic case_split_reorder();
    /*verilator no_inline_task*/
    logic [7:0] t0;
    logic [7:0] t1;
    logic [7:0] t2;
    $display("case: split and reordered completions");
    do_read(0, 64'h1_0000_1003, 300, 1'b1, t0);
    do_read(0, 64'h1_0000_2200, 512, 1'b1, t1);
    do_read(1, 64'h1_0000_3040, 100, 1'b1, t2);
    check(t0[4:0] != t1[4:0] && t1[4:0] != t2[4:0], "three reads share an index");
    send_split(t1, 64'h1_0000_2200, 512, 128);
    send_split(t2, 64'h1_0000_3040, 100, 64);
    wait_delivered(1, 1);
    check(delivered[0] == 0, "channel 0 delivered before its first read completed");
    // parts of t0 out of issue order with t1 already complete
    send_part(t0, 64'h1_0000_1003, 300, 0, 61);
    send_part(t0, 64'h1_0000_1003, 300, 61, 64);
    send_part(t0, 64'h1_0000_1003, 300, 125, 175);
    wait_delivered(0, 2);
    check(stat.cpl_dropped == 0, "no completion dropped");
  endtask

  task automatic case_m1();
    /*verilator no_inline_task*/
    logic [7:0] ta;
    logic [7:0] tb;
    logic [7:0] tc;
    int base;
    $display("case: M1 slot reuse before drain");
    base = delivered[1];
    do_read(1, 64'h2_0000_0000, 512, 1'b1, ta);
    do_read(1, 64'h2_0000_0200, 512, 1'b1, tb);
    send_split(tb, 64'h2_0000_0200, 512, 256);
    idle(4);
    check(u_dut.u_tags.entry_q[tb[4:0]].held, "M1: retired slot released before drain");
    do_read(2, 64'h2_0000_0400, 64, 1'b1, tc);
    check(tc[4:0] != tb[4:0] && tc[4:0] != ta[4:0], "M1: index reissued before its slot drained");
    send_split(tc, 64'h2_0000_0400, 64, 64);
    send_split(ta, 64'h2_0000_0000, 512, 64);
    wait_delivered(1, base + 2);
  endtask

  task automatic case_m2();
    /*verilator no_inline_task*/
    logic [7:0] tp;
    logic [7:0] t;
    int errs;
    int poisoned;
    $display("case: M2 poisoned first part");
    errs = err_count[2];
    poisoned = int'(stat.poisoned);
    do_read(2, 64'h3_0000_0100, 256, 1'b0, tp);
    send_cpl(tp, 64'h3_0000_0100, 256, 128, WT_CPL_SC, 1'b1, -1);
    idle(8);
    check(err_count[2] == errs + 1 && err_last[2] == WT_DMA_CAUSE_POISONED, "M2: poisoned error");
    check(u_dut.u_tags.entry_q[tp[4:0]].state == 2'd1, "M2: tag retired by the poisoned part");
    for (int i = 0; i < 8; i++) begin
      do_read(3, 64'h3_0001_0000 + 64'(512 * i), 512, 1'b1, t);
      check(t[4:0] != tp[4:0], "M2: live index reused");
      send_split(t, 64'h3_0001_0000 + 64'(512 * i), 512, 256);
    end
    send_cpl(tp, 64'h3_0000_0180, 128, 128, WT_CPL_SC, 1'b0, -1);
    idle(40);
    check(u_dut.u_tags.entry_q[tp[4:0]].state == 2'd0, "M2: tag not retired by its second part");
    check(chan_drained[2] && chan_tags[2] == 0, "M2: channel not drained");
    check(int'(stat.poisoned) == poisoned + 1, "M2: POISONED count");
    check(err_count[2] == errs + 1, "M2: one error for the read");
    clear_channel(2);
  endtask

  task automatic case_m3();
    /*verilator no_inline_task*/
    logic [7:0] tm;
    logic [7:0] t;
    int dropped;
    int quar;
    $display("case: M3 malformed part with more parts in flight");
    dropped = int'(stat.cpl_dropped);
    quar = int'(stat.quarantined);
    do_read(4, 64'h4_0000_0000, 256, 1'b0, tm);
    // byte count one short
    send_cpl(tm, 64'h4_0000_0000, 255, 128, WT_CPL_SC, 1'b0, -1);
    idle(8);
    check(err_last[4] == WT_DMA_CAUSE_MALFORMED, "M3: malformed error");
    check(int'(stat.quarantined) == quar + 1, "M3: index not quarantined");
    for (int i = 0; i < 8; i++) begin
      do_read(3, 64'h4_0001_0000 + 64'(512 * i), 512, 1'b1, t);
      check(t[4:0] != tm[4:0], "M3: quarantined index reused");
      send_split(t, 64'h4_0001_0000 + 64'(512 * i), 512, 128);
    end
    send_cpl(tm, 64'h4_0000_0080, 128, 128, WT_CPL_SC, 1'b0, -1);
    idle(40);
    check(int'(stat.cpl_dropped) == dropped + 1, "M3: remaining part not dropped");
    clear_channel(4);
  endtask

  // Error causes of single completions
  task automatic case_status(input wt_cpl_status_e status, input wt_dma_cause_e cause,
                             input bit quarantined);
    /*verilator no_inline_task*/
    logic [7:0] t;
    int quar;
    int poisoned;
    $display("case: completion status %0d", status);
    quar = int'(stat.quarantined);
    poisoned = int'(stat.poisoned);
    do_read(5, 64'h5_0000_0040, 64, 1'b0, t);
    send_cpl(t, 64'h5_0000_0040, 64, 0, status, 1'b0, -1);
    idle(6);
    check(err_last[5] == cause, $sformatf("status %0d: cause %0d", status, err_last[5]));
    check(int'(stat.quarantined) == quar + int'(quarantined), "status: quarantine");
    check(int'(stat.poisoned) == poisoned + 1, "status: POISONED count");
    check(chan_drained[5], "status: channel not drained");
    clear_channel(5);
  endtask

  task automatic case_malformed_kinds();
    /*verilator no_inline_task*/
    logic [7:0] t;
    $display("case: malformed address and length");
    do_read(6, 64'h6_0000_0010, 100, 1'b0, t);
    send_cpl(t, 64'h6_0000_0014, 100, 96, WT_CPL_SC, 1'b0, -1);
    idle(6);
    check(err_last[6] == WT_DMA_CAUSE_MALFORMED, "lower address mismatch is malformed");
    clear_channel(6);
    do_read(6, 64'h6_0000_0210, 100, 1'b0, t);
    send_cpl(t, 64'h6_0000_0210, 100, 100, WT_CPL_SC, 1'b0, 27);
    idle(6);
    check(err_last[6] == WT_DMA_CAUSE_MALFORMED, "too many dwords is malformed");
    clear_channel(6);
    do_read(6, 64'h6_0000_0410, 100, 1'b0, t);
    send_cpl(t, 64'h6_0000_0410, 100, 100, WT_CPL_SC, 1'b0, 0);
    idle(6);
    check(err_last[6] == WT_DMA_CAUSE_MALFORMED, "no data with status SC is malformed");
    clear_channel(6);
  endtask

  // Stage 1 reads of an index that stage 2 writes in the same cycle
  int forward_seen = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.upd.valid && u_dut.u_cpl.s1_q.valid && u_dut.u_cpl.s1_q.sop &&
        (u_dut.u_cpl.s1_index == u_dut.upd.index)) begin
      forward_seen++;
    end
  end

  task automatic case_p1();
    /*verilator no_inline_task*/
    logic [7:0] t;
    int errs;
    int forwards;
    $display("case: P1 back-to-back parts of one read");
    forwards = forward_seen;
    do_read(7, 64'h7_0000_0000, 512, 1'b1, t);
    send_split(t, 64'h7_0000_0000, 512, 64);
    wait_delivered(7, 1);
    // one-beat parts on consecutive cycles
    do_read(7, 64'h7_0000_0260, 96, 1'b1, t);
    send_part(t, 64'h7_0000_0260, 96, 0, 32);
    send_part(t, 64'h7_0000_0260, 96, 32, 32);
    send_part(t, 64'h7_0000_0260, 96, 64, 32);
    wait_delivered(7, 2);
    check(forward_seen > forwards, "P1: no part met the stage 2 write of its index");
    forwards = forward_seen;
    errs = err_count[7];
    do_read(7, 64'h7_0000_0400, 128, 1'b0, t);
    send_cpl(t, 64'h7_0000_0400, 128, 32, WT_CPL_SC, 1'b0, -1);
    send_cpl(t, 64'h7_0000_0420, 96, 0, WT_CPL_UR, 1'b0, -1);
    idle(6);
    check(forward_seen > forwards, "P1: UR did not meet the stage 2 write of its index");
    check(err_count[7] == errs + 1 && err_last[7] == WT_DMA_CAUSE_UR, "P1: one UR retire");
    check(stat.live == 0, "P1: UR left the tag live");
    check(chan_drained[7], "P1: channel not drained after UR");
    clear_channel(7);
  endtask

  // Timeouts on a fast tick; the completion is sent d cycles after the MRd
  task automatic case_p2();
    /*verilator no_inline_task*/
    int timeouts;
    int dropped;
    int outcomes_cpl;
    int outcomes_tmo;
    $display("case: P2 timeout against the last part");
    set_timing(1, 12, 1);
    outcomes_cpl = 0;
    outcomes_tmo = 0;
    for (int d = 6; d < 18; d++) begin
      logic [7:0] t;
      int errs;
      int got;
      errs = err_count[0];
      timeouts = int'(stat.timeouts);
      dropped = int'(stat.cpl_dropped);
      got = delivered[0];
      do_read(0, 64'h8_0000_0000 + 64'(512 * d), 32, 1'b1, t);
      idle(d);
      send_cpl(t, 64'h8_0000_0000 + 64'(512 * d), 32, 32, WT_CPL_SC, 1'b0, -1);
      idle(30);
      if (err_count[0] == errs) begin
        check(int'(stat.timeouts) == timeouts && int'(stat.cpl_dropped) == dropped,
              "P2: completed read counted a timeout or drop");
        check(delivered[0] == got + 1, "P2: completed read not delivered");
        outcomes_cpl++;
      end else begin
        check(err_last[0] == WT_DMA_CAUSE_TIMEOUT && err_count[0] == errs + 1, "P2: timeout error");
        check(int'(stat.timeouts) == timeouts + 1 && int'(stat.cpl_dropped) == dropped + 1,
              "P2: timed-out read not counted once");
        check(delivered[0] == got, "P2: timed-out read delivered");
        void'(expect_q[0].pop_back());
        outcomes_tmo++;
        clear_channel(0);
      end
      check(chan_drained[0], "P2: channel not drained");
    end
    check(outcomes_cpl > 0 && outcomes_tmo > 0, "P2: sweep missed one outcome");
    check(deferred_seen > 0, "P2: no timeout was deferred behind a completion");
    set_timing(4, 100, 2);
  endtask

  // Issue a read unless the channel fails first; a failed channel may withdraw its request.
  task automatic try_read(input int c, input logic [63:0] addr, input int bytes, input int errs,
                          output bit granted, output logic [7:0] tag);
    /*verilator no_inline_task*/
    logic [63:0] key;
    @(negedge clk);
    rd_req[c].valid = 1'b1;
    rd_req[c].addr = addr;
    rd_req[c].bytes = 10'(bytes);
    rd_req[c].desc = 1'b0;
    granted = 1'b0;
    tag = '0;
    while (!granted && (err_count[c] == errs)) begin
      @(posedge clk);
      granted = rd_grant[c];
    end
    @(negedge clk);
    rd_req[c] = '0;
    if (granted) begin
      key = {addr[63:2], 2'b00};
      while (!mrd_tag.exists(key)) @(negedge clk);
      tag = mrd_tag[key];
      mrd_tag.delete(key);
    end
  endtask

  // Channel events met in one cycle, for P3
  int issue_timeout_seen = 0;
  int retire_timeout_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < WT_DMA_TAGS; i++) begin
        if (u_dut.u_tags.timeout_fire[i]) begin
          // The timeout blocks the channel in its own cycle, so the read waiting there is not issued.
          if (rd_req[u_dut.u_tags.entry_q[i].owner].valid) begin
            issue_timeout_seen++;
            check(!rd_grant[u_dut.u_tags.entry_q[i].owner],
                  "P3: read issued in the cycle of a timeout");
          end
          if (u_dut.upd.valid && (u_dut.upd.state != 2'd1) &&
              (u_dut.upd.owner == u_dut.u_tags.entry_q[i].owner)) begin
            retire_timeout_seen++;
          end
        end
      end
    end
  end

  // P3: timeouts of a channel meet its issues and a stage 2 retire
  task automatic case_p3();
    /*verilator no_inline_task*/
    logic [7:0] t[3];
    $display("case: P3 timeout and issue in one cycle");
    set_timing(1, 10, 1);
    for (int g = 0; g < 14; g++) begin
      bit granted;
      int timeouts;
      int errs;
      timeouts = int'(stat.timeouts);
      errs = err_count[1];
      do_read(1, 64'h9_0000_0000 + 64'(1024 * g), 64, 1'b0, t[0]);
      idle(g);
      try_read(1, 64'h9_0000_0200 + 64'(1024 * g), 64, errs, granted, t[1]);
      if (granted) begin
        send_part(t[1], 64'h9_0000_0200 + 64'(1024 * g), 64, 0, 64);
      end
      idle(40);
      check(u_dut.u_tags.live_q[1] == 0 && chan_drained[1], "P3: channel 1 not drained");
      check(int'(stat.timeouts) == timeouts + 1, "P3: one timeout expected");
      clear_channel(1);
    end
    check(issue_timeout_seen > 0, "P3: no timeout met a read request of its channel");
    check(retire_timeout_seen > 0, "P3: no timeout met a stage 2 retire of its channel");
    // abort: drained only when the last tag retires
    set_timing(4, 100, 2);
    for (int i = 0; i < 3; i++) begin
      do_read(1, 64'h9_1000_0000 + 64'(512 * i), 128, 1'b0, t[i]);
    end
    @(negedge clk);
    chan_stop[1] = 1'b1;
    send_split(t[1], 64'h9_1000_0000 + 64'(512 * 1), 128, 64);
    send_split(t[0], 64'h9_1000_0000, 128, 64);
    idle(10);
    check(!chan_drained[1] && chan_tags[1] == 1, "P3: aborted channel drained with a tag live");
    send_split(t[2], 64'h9_1000_0000 + 64'(512 * 2), 128, 128);
    idle(8);
    check(chan_drained[1] && chan_tags[1] == 0, "P3: aborted channel not drained");
    @(negedge clk);
    chan_stop[1] = 1'b0;
    idle(2);
  endtask

  // M4: malformed right after issue, the rest held back, the index reused after T+Q
  task automatic case_m4();
    /*verilator no_inline_task*/
    logic [7:0] tm;
    logic [7:0] t;
    int back;
    int start;
    int dropped;
    $display("case: M4 malformed right after issue");
    set_timing(4, 5, 2);
    wait (stat.live == 0 && stat.quarantined == 0);
    idle(2);
    do_read(2, 64'ha_0000_0000, 256, 1'b0, tm);
    // byte count that does not fit
    send_cpl(tm, 64'ha_0000_0000, 200, 64, WT_CPL_SC, 1'b0, -1);
    rc_drain();
    start   = cycle;
    dropped = int'(stat.cpl_dropped);
    fork
      begin
        idle(50);
        send_cpl(tm, 64'ha_0000_0040, 192, 192, WT_CPL_SC, 1'b0, -1);
      end
    join_none
    // (T+Q) ticks = 15 ticks = 60 cycles
    back = 0;
    for (int i = 0; i < 40; i++) begin
      do_read(3, 64'ha_0001_0000 + 64'(512 * i), 32, 1'b1, t);
      send_part(t, 64'ha_0001_0000 + 64'(512 * i), 32, 0, 32);
      if (t[4:0] == tm[4:0]) begin
        back = cycle - start;
        break;
      end
      idle(2);
    end
    check(back >= 52 && back < 90, $sformatf("M4: index back after %0d cycles", back));
    idle(20);
    check(int'(stat.cpl_dropped) == dropped + 1, "M4: held-back part not dropped");
    clear_channel(2);
    set_timing(4, 100, 2);
  endtask

  // M5: timeout, then the late completion inside the quarantine, after one reissue and after
  // the eighth reissue
  task automatic case_m5();
    /*verilator no_inline_task*/
    logic [7:0] tt;
    logic [7:0] t;
    int dropped;
    logic [63:0] a;
    $display("case: M5 residual limit");
    set_timing(4, 3, 2);
    wait (stat.live == 0 && stat.quarantined == 0);
    idle(2);
    a = 64'hb_0000_0100;
    do_read(4, a, 64, 1'b0, tt);
    wait (err_count[4] > 0 && err_last[4] == WT_DMA_CAUSE_TIMEOUT);
    clear_channel(4);
    dropped = int'(stat.cpl_dropped);
    // (a) inside the quarantine
    check(stat.quarantined == 1, "M5a: timed-out index not quarantined");
    send_cpl(tt, a, 64, 64, WT_CPL_SC, 1'b0, -1);
    idle(8);
    check(int'(stat.cpl_dropped) == dropped + 1, "M5a: not dropped inside the quarantine");
    wait (stat.quarantined == 0);
    set_timing(4, 100, 2);
    // (b) one reissue of the index
    do_read(5, a + 64'h1000, 64, 1'b1, t);
    check(t[4:0] == tt[4:0] && t[7:5] == tt[7:5] + 3'd1, "M5b: reissue not on the timed-out index");
    send_cpl(tt, a, 64, 64, WT_CPL_SC, 1'b0, -1);
    idle(8);
    check(int'(stat.cpl_dropped) == dropped + 2, "M5b: stale generation not dropped");
    send_split(t, a + 64'h1000, 64, 64);
    idle(20);
    // (c) six more quick reads, then the eighth issue matches
    for (int i = 0; i < 6; i++) begin
      do_read(5, a + 64'h2000 + 64'(512 * i), 64, 1'b1, t);
      check(t[4:0] == tt[4:0], "M5c: quick read not on the index");
      send_split(t, a + 64'h2000 + 64'(512 * i), 64, 64);
      idle(20);
    end
    do_read(5, a, 64, 1'b1, t);
    check(t == tt, "M5c: eighth reissue does not wrap to the timed-out tag");
    send_cpl(tt, a, 64, 64, WT_CPL_SC, 1'b0, -1);
    idle(20);
    check(int'(stat.cpl_dropped) == dropped + 2,
          "M5c: late completion not taken by the eighth read");
    check(expect_q[5].size() == 0, "M5c: eighth read not delivered");
  endtask

  int tp_issued = 0;
  logic [7:0] tp_tag[CHANS];

  // Eight channels at once: one MRd a cycle, and delivery as fast as the completions arrive
  task automatic case_throughput();
    /*verilator no_inline_task*/
    int first;
    int beats;
    $display("case: throughput");
    idle(20);
    first = mrd_cycle.size();
    tp_issued = 0;
    for (int c = 0; c < CHANS; c++) begin
      fork
        automatic int ch = c;
        begin
          logic [7:0] tag;
          do_read(ch, 64'he_0000_0000 + 64'(ch << 12), 512, 1'b1, tag);
          tp_tag[ch] = tag;
          tp_issued++;
        end
      join_none
    end
    wait (tp_issued == CHANS);
    check(mrd_cycle.size() == first + CHANS, "throughput: MRd count");
    check(mrd_cycle[first+CHANS-1] - mrd_cycle[first] == CHANS - 1, $sformatf(
          "throughput: %0d MRd took %0d cycles",
          CHANS,
          mrd_cycle[first+CHANS-1] - mrd_cycle[first] + 1
          ));
    beats = delivered_beats;
    first = cycle;
    for (int c = 0; c < CHANS; c++) begin
      send_cpl(tp_tag[c], 64'he_0000_0000 + 64'(c << 12), 512, 256, WT_CPL_SC, 1'b0, -1);
      send_cpl(tp_tag[c], 64'he_0000_0100 + 64'(c << 12), 256, 256, WT_CPL_SC, 1'b0, -1);
    end
    idle(40);
    check(delivered_beats == beats + 16 * CHANS, "throughput: beats delivered");
    $display(
        "throughput: %0d completion beats in, last read beat out %0d cycles after the first in",
        16 * CHANS, last_beat_cycle - first);
    // The last read can leave only after its last completion beat, so it adds its own 16 beats.
    check(last_beat_cycle - first <= 16 * CHANS + 16 + 8,
          "throughput: delivery slower than the completions");
  endtask

  // A read held back by the quota, then by the link
  int held_done = 0;
  logic [7:0] held_tag;

  task automatic held_read(input int c, input logic [63:0] addr);
    /*verilator no_inline_task*/
    fork
      begin
        logic [7:0] tag;
        do_read(c, addr, 64, 1'b1, tag);
        held_tag  = tag;
        held_done = 1;
      end
    join_none
  endtask

  task automatic wait_held();
    /*verilator no_inline_task*/
    int guard;
    guard = 0;
    while ((held_done == 0) && (guard < 200)) begin
      @(posedge clk);
      guard++;
    end
    check(held_done == 1, "held read never issued");
  endtask

  task automatic case_masks();
    /*verilator no_inline_task*/
    logic [7:0] t0;
    logic [7:0] t1;
    int mrd_before;
    int base;
    $display("case: quota and link masks");
    @(negedge clk);
    cfg.quota = 6'd2;
    base = delivered[2];
    do_read(2, 64'hf_0000_0000, 64, 1'b1, t0);
    do_read(2, 64'hf_0000_0200, 64, 1'b1, t1);
    mrd_before = mrd_count;
    held_done  = 0;
    held_read(2, 64'hf_0000_0400);
    idle(20);
    check(mrd_count == mrd_before && held_done == 0, "quota: read issued over the quota");
    check(chan_tags[2] == 2, "quota: chan_tags");
    send_split(t1, 64'hf_0000_0200, 64, 64);
    idle(10);
    check(mrd_count == mrd_before, "quota: read issued while both tags are held");
    send_split(t0, 64'hf_0000_0000, 64, 64);
    wait_held();
    send_split(held_tag, 64'hf_0000_0400, 64, 64);
    wait_delivered(2, base + 3);
    @(negedge clk);
    cfg.quota = 6'd16;
    for (int k = 0; k < 2; k++) begin
      mrd_before = mrd_count;
      held_done  = 0;
      @(negedge clk);
      if (k == 0) link.link_up = 1'b0;
      else link.bus_master = 1'b0;
      held_read(3, 64'hf_0001_0000 + 64'(512 * k));
      idle(20);
      check(mrd_count == mrd_before && held_done == 0,
            "read issued while the link is down or not bus master");
      @(negedge clk);
      link.link_up = 1'b1;
      link.bus_master = 1'b1;
      wait_held();
      send_split(held_tag, 64'hf_0001_0000 + 64'(512 * k), 64, 64);
    end
    idle(20);
  endtask

  // Reads inside one dword, and TICK 0 acting as a tick every cycle
  task automatic case_short();
    /*verilator no_inline_task*/
    logic [7:0] t;
    int errs;
    int start;
    $display("case: one-dword reads and TICK 0");
    for (int i = 0; i < 5; i++) begin
      int bytes;
      bytes = (i < 3) ? 3 - i : 2 + i;
      do_read(6, 64'hf_1000_0001 + 64'(512 * i) + 64'(i), bytes, 1'b1, t);
      send_split(t, 64'hf_1000_0001 + 64'(512 * i) + 64'(i), bytes, 64);
    end
    wait_delivered(6, delivered[6]);
    set_timing(0, 20, 1);
    errs  = err_count[6];
    start = cycle;
    do_read(6, 64'hf_1001_0000, 8, 1'b0, t);
    while ((err_count[6] == errs) && (cycle - start < 100)) @(posedge clk);
    check(err_last[6] == WT_DMA_CAUSE_TIMEOUT && cycle - start >= 20 && cycle - start < 30,
          $sformatf("TICK 0: timeout after %0d cycles", cycle - start));
    clear_channel(6);
    set_timing(4, 100, 2);
    idle(40);
  endtask

  task automatic case_writes();
    /*verilator no_inline_task*/
    $display("case: writes with credits");
    @(negedge clk);
    level_ph = 2;
    level_pd = 40;
    idle(4);
    fork
      do_write(0, 64'hc_0000_0000, 64);
      do_write(8, 64'hc_0001_0000, 1);
      do_write(4, 64'hc_0002_0000, 128);
      begin
        do_write(5, 64'hc_0003_0000, 100);
        do_write(5, 64'hc_0003_0400, 3);
      end
      begin
        logic [7:0] t;
        do_read(6, 64'hc_0004_0000, 512, 1'b1, t);
        send_split(t, 64'hc_0004_0000, 512, 256);
      end
    join
    idle(100);
    check(wr_done[0] == 1 && wr_done[8] == 1 && wr_done[4] == 1 && wr_done[5] == 2,
          "writes not all sent");
    @(negedge clk);
    level_ph += 62;
    level_pd += 984;
    // RQ back-pressure
    fork
      do_write(1, 64'hc_0005_0000, 40);
      begin
        for (int i = 0; i < 12; i++) begin
          @(negedge clk);
          rq_ready = i[0];
        end
        rq_ready = 1'b1;
      end
    join
    idle(60);
    check(wr_done[1] == 1, "write under back-pressure not sent");
  endtask

  // Many channels at once, random splits
  task automatic case_random(input int reads);
    /*verilator no_inline_task*/
    $display("case: random reads on all channels");
    // Completions of 96 reads queue on RC for far longer than 100 ticks, so the timeout is
    // raised to keep every read live whatever the order the threads run in.
    set_timing(4, 2000, 2);
    rc_gaps = 1'b1;
    fork
      for (int c = 0; c < CHANS; c++) begin
        automatic int ch = c;
        fork
          for (int i = 0; i < reads; i++) begin
            logic [7:0] t;
            logic [63:0] a;
            int bytes;
            int rcb;
            a = 64'hd_0000_0000 + 64'(ch << 20) + 64'(i << 9) + 64'($urandom_range(0, 255));
            bytes = $urandom_range(1, 512 - int'(a[8:0]));
            rcb = ($urandom_range(0, 1) == 0) ? 64 : 128;
            do_read(ch, a, bytes, 1'b1, t);
            fork
              automatic logic [7:0] tag = t;
              automatic logic [63:0] aa = a;
              automatic int bb = bytes;
              automatic int rr = rcb;
              begin
                idle($urandom_range(0, 60));
                send_split(tag, aa, bb, rr);
              end
            join_none
          end
        join_none
      end
    join
    idle(reads * 200);
    rc_gaps = 1'b0;
    set_timing(4, 100, 2);
    for (int c = 0; c < CHANS; c++) begin
      check(expect_q[c].size() == 0, $sformatf(
            "random: channel %0d has %0d reads undelivered", c, expect_q[c].size()));
    end
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_wt_dma_engine: watchdog, rd_req valid %b, stop %b, live %0d, quarantined %0d",
             {rd_req[7].valid, rd_req[6].valid, rd_req[5].valid, rd_req[4].valid, rd_req[3].valid,
              rd_req[2].valid, rd_req[1].valid, rd_req[0].valid}, chan_stop, stat.live,
             stat.quarantined);
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    link = '0;
    link.link_up = 1'b1;
    link.bus_master = 1'b1;
    link.requester_id = 16'h0100;
    link.max_payload = 3'd2;
    link.max_read = 3'd2;
    cfg.tick = 10'd4;
    cfg.timeout = 16'd100;
    cfg.quarantine = 8'd2;
    cfg.quota = 6'd16;
    for (int s = 0; s < SOURCES; s++) begin
      src_dwords[s] = 0;
      src_beat[s] = 0;
      src_count[s] = 0;
      wr_done[s] = 0;
    end
    for (int c = 0; c < CHANS; c++) begin
      beat_no[c]   = 0;
      delivered[c] = 0;
      err_count[c] = 0;
      err_last[c]  = WT_DMA_CAUSE_NONE;
    end
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    idle(3);
    check(rc_ready, "rc_ready low out of reset");

    case_split_reorder();
    case_m1();
    case_m2();
    case_m3();
    case_status(WT_CPL_UR, WT_DMA_CAUSE_UR, 1'b0);
    case_status(WT_CPL_CA, WT_DMA_CAUSE_CA, 1'b0);
    case_malformed_kinds();
    case_p1();
    case_p2();
    case_p3();
    case_m4();
    case_m5();
    case_throughput();
    case_masks();
    case_short();
    case_writes();
    case_random(12);

    idle(50);
    for (int c = 0; c < CHANS; c++) begin
      check(expect_q[c].size() == 0, $sformatf(
            "channel %0d: %0d reads not delivered", c, expect_q[c].size()));
    end
    check(stat.live == 0, "tags still live at the end");
    $display(
        "reads issued %0d, writes %0d, beats delivered %0d, dropped %0d, timeouts %0d, poisoned %0d",
        mrd_count, mwr_count, delivered_beats, stat.cpl_dropped, stat.timeouts, stat.poisoned);
    if (errors == 0) begin
      $display("PASS tb_wt_dma_engine");
    end else begin
      $display("FAIL tb_wt_dma_engine: %0d errors", errors);
    end
    $finish;
  end

endmodule
