// Unit testbench of wt_norm: headlines against a byte-serial reference normalizer.
module tb_wt_norm;
  import wt_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int FEEDS = WT_FEEDS;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    wt_sym_t   symbol;
    wt_stamp_t stamp;
    wt_story_t story;
  } exp_sym_t;

  typedef struct {
    bit start;
    bit last;
    bit trunc;
    wt_stamp_t last_stamp;
    wt_story_t story;
  } exp_flags_t;

  typedef struct {
    wt_sym_t symbol;
    int      beat;    // beat of the symbol's last byte
    int      lane;
  } ref_sym_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  wt_lane_beat_t lane_beat;
  wt_story_rec_t story;
  wt_twr_t twr;
  wt_ver_t ver;
  wt_sym_group_t sym;
  wt_busy_t busy;
  int unsigned tb_cycle = 0;

  always #1.28 clk = ~clk;

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  wt_norm u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .lane_beat(lane_beat),
      .story(story),
      .twr(twr),
      .ver(ver),
      .sym(sym),
      .busy(busy)
  );

  function automatic wt_stamp_t stamp_of(input int unsigned c);
    return wt_stamp_t'(c * 3 + 7);
  endfunction

  // REFERENCE MAP AND NORMALIZER
  wt_map_entry_t model_map[FEEDS][2][256];

  function automatic void model_reset();
    for (int f = 0; f < FEEDS; f++)
    for (int v = 0; v < 2; v++)
    for (int c = 0; c < 256; c++) model_map[f][v][c] = wt_default_map(8'(c));
  endfunction

  // Byte-serial reference: a continuation byte extends the symbol of the byte just before it.
  function automatic void normalize(input bytes_t b, input int beat_of[$], input int lane_of[$],
                                    input int feed, input int version, ref ref_sym_t out[$]);
    bit blank;
    bit open;
    out.delete();
    blank = 0;
    open  = 0;
    foreach (b[j]) begin
      wt_map_entry_t e;
      ref_sym_t s;
      e = model_map[feed][version][b[j]];
      s.symbol = e.symbol;
      s.beat = beat_of[j];
      s.lane = lane_of[j];
      case (e.action)
        WT_ACT_EMIT: begin
          out.push_back(s);
          blank = 0;
          open  = 1;
        end
        WT_ACT_BLANK: begin
          if (!blank) begin
            out.push_back(s);
            open = 1;
          end else begin
            open = 0;
          end
          blank = 1;
        end
        WT_ACT_DROP: open = 0;
        WT_ACT_CONT: begin
          if (open) begin
            out[$].beat = beat_of[j];
            out[$].lane = lane_of[j];
          end
        end
      endcase
    end
  endfunction

  // EXPECTATIONS AND CHECKER
  exp_sym_t exp_syms[int unsigned][$];
  exp_flags_t exp_flags[int unsigned];
  int errors = 0;
  int symbols_checked = 0;
  int groups_checked = 0;
  int held_checked = 0;
  bit inflight = 0;
  bit inflight_version = 0;
  bit record_now = 0;
  bit record_version = 0;
  bit was_inflight = 0;
  bit was_inflight_version = 0;
  bit was_record = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", tb_cycle, message);
  endfunction

  // Output groups are logged and compared with the expectations at the end, because a
  // story's expectations are known only once its last beat has been sent.
  wt_sym_group_t observed[int unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      if (sym.valid != 0 || sym.start || sym.last) observed[tb_cycle] = sym;
      // busy is registered, so it shows the stimulus of the cycle before
      if (was_inflight && !busy.map[was_inflight_version])
        fail("map version of the story in flight not busy");
      if (!was_inflight && !was_record && busy.map != 2'b00)
        fail($sformatf("busy %b without a story", busy.map));
      if (busy.image != 0 || busy.rules != 0 || busy.tmpl != 0)
        fail("busy bits of other tables set");
    end
    was_inflight = inflight;
    was_inflight_version = inflight_version;
    was_record = rst_n && record_now;
  end

  function automatic void compare_all();
    int unsigned cycles[$];
    foreach (observed[c]) cycles.push_back(c);
    foreach (exp_syms[c]) if (!observed.exists(c)) cycles.push_back(c);
    foreach (exp_flags[c]) if (!observed.exists(c) && !exp_syms.exists(c)) cycles.push_back(c);
    cycles.sort();
    foreach (cycles[n]) begin
      int unsigned c;
      exp_sym_t expected[$];
      exp_flags_t flags;
      wt_sym_group_t g;
      int count;
      c = cycles[n];
      g = observed.exists(c) ? observed[c] : '0;
      if (exp_syms.exists(c)) expected = exp_syms[c];
      flags = exp_flags.exists(c) ? exp_flags[c] : '{default: 0};
      count = 0;
      for (int i = 0; i < 8; i++) count += int'(g.valid[i]);
      if ((g.valid & (g.valid + 8'd1)) != 0)
        fail($sformatf("cycle %0d valid bits %b not packed", c, g.valid));
      if (count != expected.size()) begin
        fail($sformatf("cycle %0d: %0d symbols, expected %0d", c, count, expected.size()));
      end else begin
        foreach (expected[i]) begin
          symbols_checked++;
          if (g.symbol[i] !== expected[i].symbol || g.stamp[i] !== expected[i].stamp
              || g.story !== expected[i].story) begin
            fail($sformatf(
                 "cycle %0d slot %0d symbol %0d stamp %h story %0d, expected %0d %h %0d",
                 c,
                 i,
                 g.symbol[i],
                 g.stamp[i],
                 g.story,
                 expected[i].symbol,
                 expected[i].stamp,
                 expected[i].story
                 ));
          end
        end
      end
      if (g.start !== flags.start || g.last !== flags.last) begin
        fail($sformatf(
             "cycle %0d start %b last %b, expected %b %b",
             c,
             g.start,
             g.last,
             flags.start,
             flags.last
             ));
      end
      if (flags.start || flags.last) begin
        groups_checked++;
        if (g.story !== flags.story)
          fail($sformatf("cycle %0d group story %0d expected %0d", c, g.story, flags.story));
      end
      if (flags.last && (g.trunc !== flags.trunc || g.last_stamp !== flags.last_stamp)) begin
        fail($sformatf(
             "cycle %0d trunc %b last_stamp %h, expected %b %h",
             c,
             g.trunc,
             g.last_stamp,
             flags.trunc,
             flags.last_stamp
             ));
      end
    end
    observed.delete();
    exp_syms.delete();
    exp_flags.delete();
  endfunction

  // DR-11: the character's symbol carries the stamp of the beat of its continuation byte.
  int dr11_checked = 0;

  function automatic void check_dr11(input wt_story_t story_id, input int unsigned beat_cycle);
    int found;
    found = 0;
    foreach (observed[c]) begin
      if (observed[c].story == story_id) begin
        for (int i = 0; i < 8; i++) begin
          if (observed[c].valid[i] && observed[c].symbol[i] == WT_SYM_OTHER) begin
            found++;
            if (observed[c].stamp[i] !== stamp_of(
                    beat_cycle
                ) || c != beat_cycle + WT_LAT_NORM) begin
              fail($sformatf(
                   "DR-11: stamp %h at cycle %0d, expected %h at %0d",
                   observed[c].stamp[i],
                   c,
                   stamp_of(
                       beat_cycle
                   ),
                   beat_cycle + WT_LAT_NORM
                   ));
            end
          end
        end
      end
    end
    if (found != 1) fail($sformatf("DR-11: %0d symbols for the split character", found));
    else dr11_checked++;
  endfunction

  // LOADER
  // Writes wait while the shadow version is busy, as the loader does.
  typedef struct {
    int feed;
    int word;
    logic [63:0] data;
  } map_write_t;

  map_write_t write_queue[$];
  bit flip_request = 0;
  int writes_done = 0;
  int writes_held = 0;

  function automatic void queue_random_map(input int feed, input int words);
    for (int w = 0; w < words; w++) begin
      map_write_t m;
      m.feed = feed;
      m.word = $urandom_range(0, 31);
      for (int i = 0; i < 8; i++) begin
        wt_map_entry_t e;
        e.action = wt_map_act_e'($urandom_range(0, 3));
        e.symbol = wt_sym_t'($urandom_range(0, 63));
        m.data[8*i+:8] = e;
      end
      write_queue.push_back(m);
    end
  endfunction

  // One cycle of stimulus, driven at the falling edge.
  task automatic drive(input bit record_valid, input wt_story_rec_t record, input bit beat_valid,
                       input wt_lane_beat_t beat, output int unsigned at_cycle);
    @(negedge clk);
    at_cycle = tb_cycle;
    if (flip_request) begin
      ver.map = !ver.map;
      flip_request = 0;
    end
    story = record;
    story.valid = record_valid;
    lane_beat = beat;
    lane_beat.valid = beat_valid;
    lane_beat.stamp = stamp_of(tb_cycle);
    twr = '0;
    twr.data = {$urandom(), $urandom()};
    twr.addr = 16'($urandom());
    record_now = record_valid;
    record_version = record.ver.map;
    if (write_queue.size() > 0) begin
      if (busy.map[!ver.map] || (record_valid && record.ver.map != ver.map)) begin
        writes_held++;
      end else begin
        map_write_t m;
        m = write_queue.pop_front();
        twr.valid = 1'b1;
        twr.table_id = WT_TBL_MAP;
        twr.addr = 16'(m.feed * 32 + m.word);
        twr.data = m.data;
        for (int i = 0; i < 8; i++) model_map[m.feed][!ver.map][8*m.word+i] = m.data[8*i+:8];
        writes_done++;
      end
    end else if ($urandom_range(0, 9) == 0) begin
      twr.valid = 1'b1;
      twr.table_id = wt_table_e'($urandom_range(1, 7));
    end
  endtask

  task automatic idle(input int cycles);
    int unsigned   c;
    wt_story_rec_t r;
    wt_lane_beat_t b;
    r = '0;
    b = '0;
    b.data = {$urandom(), $urandom()};
    repeat (cycles) drive(0, r, 0, b, c);
    if (cycles > 0) begin
      inflight = inflight && 0;
    end
  endtask

  task automatic commit();
    @(negedge clk);
    ver.map   = !ver.map;
    ver.image = 1'($urandom());
  endtask

  // HEADLINE GENERATOR
  function automatic bytes_t str(input string text);
    bytes_t b;
    for (int i = 0; i < text.len(); i++) b.push_back(text[i]);
    return b;
  endfunction

  function automatic bytes_t hex(input string text);
    bytes_t b;
    for (int i = 0; i + 1 < text.len(); i += 2) b.push_back(8'(text.substr(i, i + 1).atohex()));
    return b;
  endfunction

  function automatic bytes_t join3(input bytes_t a, input bytes_t b, input bytes_t c);
    bytes_t r;
    foreach (a[i]) r.push_back(a[i]);
    foreach (b[i]) r.push_back(b[i]);
    foreach (c[i]) r.push_back(c[i]);
    return r;
  endfunction

  function automatic bytes_t random_headline(input int length);
    bytes_t b;
    while (b.size() < length) begin
      int kind;
      kind = $urandom_range(0, 99);
      if (kind < 30)
        b.push_back(8'($urandom_range(0, 1) ? $urandom_range(8'h61, 8'h7a) : $urandom_range(
                    8'h41, 8'h5a)));
      else if (kind < 40) b.push_back(8'($urandom_range(8'h30, 8'h39)));
      else if (kind < 55) begin
        byte unsigned blanks[4] = '{8'h20, 8'h09, 8'h0a, 8'h0d};
        repeat ($urandom_range(1, 4)) b.push_back(blanks[$urandom_range(0, 3)]);
      end else if (kind < 63) b.push_back(8'($urandom_range(8'h21, 8'h2f)));
      else if (kind < 67) b.push_back(8'($urandom_range(0, 1) ? 8'h7f : $urandom_range(0, 8'h08)));
      else if (kind < 85) begin
        int continuation;
        continuation = $urandom_range(1, 3);
        b.push_back(8'(continuation == 1 ? $urandom_range(8'hc2, 8'hdf
                    ) : continuation == 2 ? $urandom_range(8'he0, 8'hef) : $urandom_range(
                    8'hf0, 8'hf4)));
        repeat (continuation) b.push_back(8'($urandom_range(8'h80, 8'hbf)));
      end else if (kind < 92) b.push_back(8'($urandom_range(8'h80, 8'hbf)));
      else b.push_back(8'($urandom_range(8'hc0, 8'hff)));
    end
    b = b[0:length-1];
    return b;
  endfunction

  // STORY DRIVER
  int stories = 0;
  wt_story_t story_number = '0;
  wt_story_t aborted_story = '0;

  // Sends one headline. lead = cycles from the story record to the first beat (0 = same cycle),
  // trunc_keep >= 0 truncates the headline after that many bytes.
  task automatic send_story(input bytes_t headline, input int start_lane, input int feed,
                            input int lead, input int gap_percent, input int trunc_keep,
                            input int reset_beat, output int unsigned beat_cycles[$]);
    wt_story_rec_t record;
    wt_lane_beat_t beat;
    bytes_t delivered;
    int beat_of[$];
    int lane_of[$];
    int beats;
    int length;
    bit truncated;
    int unsigned c;
    int version;
    ref_sym_t ref_syms[$];
    int last_lane[$];
    bit aborted;
    beat_cycles.delete();
    length = headline.size();
    truncated = (trunc_keep >= 0) && (trunc_keep < length);
    if (truncated) length = trunc_keep;
    beats = (start_lane + length + 7) / 8;
    if (beats == 0) beats = 1;
    if (truncated && $urandom_range(0, 1) && ((start_lane + length) % 8 == 0)) beats++;
    version = ver.map;
    record = '0;
    record.lane = 1'b0;
    record.story = story_number;
    record.feed = wt_feed_t'(feed);
    record.ver = ver;
    record.hl_length = WT_HL_LEN_W'(headline.size());
    beat = '0;
    for (int i = 0; i < lead; i++) begin
      beat.data = {$urandom(), $urandom()};
      drive(i == 0, record, 0, beat, c);
      if (i == 0) begin
        inflight = 1;
        inflight_version = version;
      end
    end
    aborted = 0;
    for (int k = 0; k < beats; k++) begin
      if (k == reset_beat) begin
        aborted = 1;
        aborted_story = record.story;
        line_reset();
        break;
      end
      if (k > 0) begin
        while ($urandom_range(
            0, 99
        ) < gap_percent) begin
          beat.data = {$urandom(), $urandom()};
          drive(0, record, 0, beat, c);
        end
      end
      beat.start = (k == 0);
      beat.last  = (k == beats - 1);
      beat.trunc = beat.last && truncated;
      beat.story = story_number;
      beat.data  = {$urandom(), $urandom()};
      beat.keep  = '0;
      for (int lane = 0; lane < 8; lane++) begin
        int position;
        position = 8 * k + lane - start_lane;
        if (position >= 0 && position < length) begin
          beat.keep[lane] = 1'b1;
          beat.data[8*lane+:8] = headline[position];
          delivered.push_back(headline[position]);
          beat_of.push_back(k);
          lane_of.push_back(lane);
        end
      end
      drive(lead == 0 && k == 0, record, 1, beat, c);
      beat_cycles.push_back(c);
      inflight = 1;
      inflight_version = version;
    end
    @(negedge clk);
    inflight = 0;
    record_now = 0;
    story.valid = 0;
    lane_beat.valid = 0;
    twr.valid = 0;
    stories++;
    story_number++;
    if (aborted) return;

    // Expected groups, flags and symbols
    for (int k = 0; k < beats; k++) begin
      exp_flags_t flags;
      flags.start = (k == 0);
      flags.last = (k == beats - 1);
      flags.trunc = flags.last && truncated;
      flags.last_stamp = stamp_of(beat_cycles[k]);
      flags.story = record.story;
      if (flags.start || flags.last) exp_flags[beat_cycles[k]+WT_LAT_NORM] = flags;
    end
    normalize(delivered, beat_of, lane_of, feed, version, ref_syms);
    foreach (ref_syms[i]) begin
      exp_sym_t e;
      int unsigned out_cycle;
      int k;
      k = ref_syms[i].beat;
      out_cycle = beat_cycles[k] + WT_LAT_NORM;
      // A symbol ending a beat that is followed by a gap leaves in the idle cycle after
      // the next beat shows no continuation byte.
      if (ref_syms[i].lane == 7 && k < beats - 1 && beat_cycles[k+1] > beat_cycles[k] + 1) begin
        out_cycle = beat_cycles[k+1] + 2;
        held_checked++;
      end
      e.symbol = ref_syms[i].symbol;
      e.stamp  = stamp_of(beat_cycles[k]);
      e.story  = record.story;
      exp_syms[out_cycle].push_back(e);
    end
  endtask

  task automatic line_reset();
    @(negedge clk);
    foreach (observed[c]) if (observed[c].story == aborted_story) observed.delete(c);
    compare_all();
    lane_beat.valid = 1'b0;
    story.valid = 1'b0;
    twr.valid = 1'b0;
    record_now = 0;
    #0.2 rst_n = 1'b0;
    inflight = 0;
    write_queue.delete();
    model_reset();
    repeat (3) @(negedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_wt_norm: watchdog");
    $fatal(1);
  end

  // SEQUENCE
  initial begin
    int seed;
    int unsigned cycles[$];
    bytes_t h;
    wt_map_entry_t probe;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    lane_beat = '0;
    story = '0;
    twr = '0;
    ver = '0;
    model_reset();

    // Reset map spot checks, independent of the package function
    probe = wt_default_map(8'h61);
    if (probe.action != WT_ACT_EMIT || probe.symbol != 6'd1) fail("default map a");
    probe = wt_default_map(8'h5a);
    if (probe.action != WT_ACT_EMIT || probe.symbol != 6'd26) fail("default map Z");
    probe = wt_default_map(8'h30);
    if (probe.action != WT_ACT_EMIT || probe.symbol != 6'd27) fail("default map 0");
    probe = wt_default_map(8'h09);
    if (probe.action != WT_ACT_BLANK || probe.symbol != WT_SYM_BLANK) fail("default map tab");
    probe = wt_default_map(8'ha9);
    if (probe.action != WT_ACT_CONT) fail("default map continuation");
    probe = wt_default_map(8'h01);
    if (probe.action != WT_ACT_DROP) fail("default map control");

    #0.3 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;

    // First cycle after reset: record, first beat and a map write at once
    queue_random_map(1, 1);
    h = str("Reset+1");
    send_story(h, 2, 0, 0, 0, -1, -1, cycles);
    idle(4);

    // DR-11: two-byte character split across beats takes the later beat's stamp
    h = join3(str("ab caf"), hex("c3a9"), str(" x"));
    send_story(h, 1, 0, 1, 0, -1, -1, cycles);
    idle(6);
    check_dr11(story_number - 1'b1, cycles[1]);
    // Same with a gap after the lead byte's beat, and a character whose bytes fill a beat
    h = join3(str("ab caf"), hex("c3a9"), str(" x"));
    send_story(h, 1, 0, 1, 100 - 1, -1, -1, cycles);
    idle(6);
    check_dr11(story_number - 1'b1, cycles[1]);
    h = join3(str("1234567"), hex("e2808080808080808080"), str("z"));
    send_story(h, 0, 0, 2, 0, -1, -1, cycles);
    h = join3(str("1234567"), hex("f09f9880"), str(" end"));
    send_story(h, 0, 0, 0, 50, -1, -1, cycles);
    idle(6);

    // Blank runs, drops, stray continuation bytes, a headline with no symbols
    h = str("  a \t\n b\r\r  c  ");
    send_story(h, 5, 0, 1, 0, -1, -1, cycles);
    h = hex("01027f8081");
    send_story(h, 3, 0, 1, 0, -1, -1, cycles);
    h = join3(hex("90"), str("A"), hex("019020902090"));
    send_story(h, 7, 0, 0, 0, -1, -1, cycles);
    h = str("x");
    send_story(h, 7, 0, 3, 0, -1, -1, cycles);
    // Truncated headlines, one ending with an empty beat
    h = random_headline(40);
    send_story(h, 0, 0, 1, 0, 16, -1, cycles);
    h = random_headline(40);
    send_story(h, 4, 0, 1, 0, 0, -1, cycles);
    idle(6);

    // Eight symbols a beat, back to back, 256 bytes
    h = random_headline(256);
    for (int i = 0; i < 256; i++) h[i] = 8'($urandom_range(8'h61, 8'h7a));
    send_story(h, 0, 0, 1, 0, -1, -1, cycles);

    // New maps through the shadow copy, committed between stories and during one
    for (int f = 0; f < FEEDS; f++) queue_random_map(f, 40);
    idle(200);
    commit();
    for (int i = 0; i < 20; i++) begin
      send_story(random_headline($urandom_range(1, 256)), $urandom_range(0, 7), $urandom_range(
                 0, FEEDS - 1), $urandom_range(0, 3), 0, -1, -1, cycles);
    end
    queue_random_map(2, 30);
    fork
      send_story(random_headline(200), 0, 2, 1, 10, -1, -1, cycles);
      begin
        repeat (5) @(negedge clk);
        flip_request = 1;
      end
    join
    idle(40);

    // Reset in mid-headline, then a story in the first cycle after it
    for (int i = 0; i < 6; i++) begin
      send_story(random_headline(120), $urandom_range(0, 7), 0, 1, 0, -1, 4 + i, cycles);
      send_story(random_headline($urandom_range(1, 60)), $urandom_range(0, 7), $urandom_range(
                 0, FEEDS - 1), 0, 0, -1, -1, cycles);
      idle($urandom_range(0, 5));
    end

    // Random traffic with map updates and commits
    for (int i = 0; i < 4000; i++) begin
      int trunc_keep;
      trunc_keep = ($urandom_range(0, 19) == 0) ? $urandom_range(0, 40) : -1;
      send_story(random_headline(
                 ($urandom_range(0, 3) == 0) ? $urandom_range(1, 12) : $urandom_range(1, 256)),
                 $urandom_range(0, 7), $urandom_range(0, FEEDS - 1), $urandom_range(0, 3),
                 (i % 4 == 0) ? 20 : 0, trunc_keep, -1, cycles);
      if ($urandom_range(0, 49) == 0)
        queue_random_map($urandom_range(0, FEEDS - 1), $urandom_range(1, 32));
      if ($urandom_range(0, 99) == 0 && write_queue.size() == 0) commit();
      idle($urandom_range(0, 3));
    end
    idle(20);

    compare_all();
    if (held_checked < 20 || writes_done < 500 || dr11_checked != 2)
      fail("scenario coverage too thin");
    $display(
        "stories %0d, symbols %0d, edge groups %0d, held across gaps %0d, map writes %0d (%0d held)",
        stories, symbols_checked, groups_checked, held_checked, writes_done, writes_held);
    if (errors == 0) begin
      $display("PASS tb_wt_norm");
      $finish;
    end else begin
      $display("FAIL tb_wt_norm: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
