// Unit test of wt_disp and wt_eq around a behavioural model of the scan array.
module tb_wt_dispeq;
  import wt_pkg::*;

`ifdef TB_SMALL
  localparam wt_cfg_t CFG = WT_CFG_SMALL;
`else
  localparam wt_cfg_t CFG = WT_CFG_FULL;
`endif
  localparam int CONTEXTS = 2 * CFG.engines;
  localparam int BUFFERS = 4 * CFG.engines;
  localparam int NCYC = 120000;  // schedule length and watchdog
  localparam int W0_WAIT_MAX = 8;
  localparam int STAMP_OFFSET = 32'hF000;  // the stamp counter wraps during the test
  localparam int REL = WT_REL_AT;
  localparam int ARRIVE = 6;  // rx, arb and norm latencies from stamp to wt_disp
  localparam int KWS = 32;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  wt_sym_group_t [1:0] sym;
  wt_story_rec_t [1:0] story;
  wt_twr_t twr;
  wt_ver_t ver;
  logic [127:0] rbuf_free;
  logic [63:0] ctx_free;
  wt_ctx_load_t [1:0] ctx_load;
  wt_win_write_t [1:0][2:0] win_write;
  wt_beat_map_t [1:0] beat_map;
  wt_busy_t disp_busy;
  wt_event_req_t disp_event;
  wt_event_req_t eq_event;
  logic [WT_COUNTERS-1:0][1:0] disp_count;
  logic [WT_COUNTERS-1:0][1:0] eq_count;
  wt_res_read_t [1:0][1:0] res_read;
  wt_res_data_t [1:0][1:0] res_data;
  wt_release_t [1:0] release_beat;
  wt_stamp_t cycle16;

  wt_disp #(
      .CFG(CFG)
  ) u_disp (
      .clk(clk),
      .rst_n(rst_n),
      .sym(sym),
      .story(story),
      .twr(twr),
      .ver(ver),
      .rbuf_free(rbuf_free),
      .ctx_free(ctx_free),
      .ctx_load(ctx_load),
      .win_write(win_write),
      .beat_map(beat_map),
      .busy(disp_busy),
      .event_out(disp_event),
      .count(disp_count)
  );

  wt_eq #(
      .CFG(CFG)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .beat_map(beat_map),
      .res_data(res_data),
      .cycle(cycle16),
      .res_read(res_read),
      .release_beat(release_beat),
      .rbuf_free(rbuf_free),
      .event_out(eq_event),
      .count(eq_count)
  );

  // RANDOM NUMBERS
  int unsigned rng_state = 32'h1234_5678;

  // Often-called functions and tasks stay out of line to keep the generated C++ small. They use
  // the testbench's own variables, which the simulator reports as impure for such a routine.
  /*verilator lint_off IMPURE*/
  function automatic int rnd(int n);
    /*verilator no_inline_task*/
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return (n <= 1) ? 0 : int'(rng_state % n);
  endfunction

  function automatic logic [31:0] rnd32();
    /*verilator no_inline_task*/
    void'(rnd(2));
    return rng_state;
  endfunction

  // ERRORS
  int errors = 0;

  function automatic void fail(string msg);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $time, msg);
  endfunction

  // KEYWORDS
  int kw_len[KWS];
  int kw_sym[KWS] [16];
  int kw_id [KWS];

  function automatic void kw_set(int i, int len, int s[16]);
    kw_len[i] = len;
    for (int j = 0; j < 16; j++) kw_sym[i][j] = s[j];
    kw_id[i] = (i * 37 + 5) % 256;
  endfunction

  function automatic void make_keywords();
    int s[16];
    foreach (s[j]) s[j] = 0;
    s[0] = 4;
    kw_set(0, 1, s);
    s[0] = 1;
    s[1] = 2;
    kw_set(1, 2, s);
    s[0] = 2;
    s[1] = 3;
    kw_set(2, 2, s);
    s[0] = 1;
    s[1] = 2;
    s[2] = 3;
    kw_set(3, 3, s);
    s[0] = 3;
    s[1] = 4;
    s[2] = 1;
    kw_set(4, 3, s);
    for (int j = 0; j < 16; j++) s[j] = (j % 4) + 1;
    kw_set(5, 16, s);
    s[0] = 2;
    s[1] = 2;
    s[2] = 2;
    kw_set(6, 3, s);
    s[0] = 9;
    s[1] = 8;
    s[2] = 7;
    s[3] = 6;
    s[4] = 5;
    s[5] = 9;
    kw_set(7, 6, s);
    for (int j = 0; j < 16; j++) s[j] = 10 + j;
    kw_set(8, 16, s);
    for (int i = 9; i < KWS; i++) begin
      int len;
      len = 2 + rnd(7);
      for (int j = 0; j < 16; j++) s[j] = 1 + rnd(4);
      kw_set(i, len, s);
    end
  endfunction

  // HEADLINES
  class Win;
    int lane;
    int hl;
    int k;
    bit warm;
    int first_pos;
    int last_pos;  // last position the window steps through
    int report_first;
    int report_last;  // -1 when it reports nothing
    int expect_load;
    bit loaded;
    bit lost;
    int ctx;
    int rbuf;
    bit written[31];
    bit got_last;
    bit finished;
    int pending_results;
    bit final_released;
    bit slow;
  endclass

  class Headline;
    int id;
    int lane;
    int story;
    int image;
    bit trunc;
    int n;
    int sym[256];
    int beat[256];  // cycle of the beat that carries each symbol's last byte
    int arrive[256];  // cycle the symbol reached wt_disp
    int last_beat;
    bit last_group_empty;
    int hit_n[256];
    int hit_id[256][4];
    Win win[16];
    bit slow_window[16];
  endclass

  class BeatExp;
    Headline h;
    int beat;
    int first_pos;
    int count;
    bit start;
    bit last;
  endclass

  Headline headlines[$];
  BeatExp expect_map[2][$];
  BeatExp expect_release[2][$];
  Win expect_loads[2][$];

  // schedule of lane inputs
  wt_sym_group_t sched_sym[2][NCYC];
  wt_story_rec_t sched_story[2][NCYC];
  int lane_free_at[2];  // first cycle a new headline's story record may use
  int story_counter = 0;
  bit slow_next = 1'b0;  // mark window 1 of the next headline slow
  bit slow_every = 1'b0;  // mark every window of the next headlines slow
  int force_image = -1;

  function automatic wt_stamp_t stamp_of(int c);
    return wt_stamp_t'(c + STAMP_OFFSET);
  endfunction

  function automatic void compute_hits(Headline h);
    /*verilator no_inline_task*/
    for (int p = 0; p < h.n; p++) begin
      h.hit_n[p] = 0;
      for (int i = 0; i < KWS; i++) begin
        bit match;
        if (kw_len[i] > p + 1) continue;
        match = 1'b1;
        for (int j = 0; j < kw_len[i]; j++) begin
          if (h.sym[p-kw_len[i]+1+j] != kw_sym[i][j]) match = 1'b0;
        end
        if (match && h.hit_n[p] < 4) begin
          h.hit_id[p][h.hit_n[p]] = kw_id[i];
          h.hit_n[p]++;
        end
      end
    end
  endfunction

  function automatic int pick_symbol();
    return (rnd(10) < 7) ? 1 + rnd(4) : rnd(64);
  endfunction

  // Builds one headline from per-beat symbol counts and puts it in the schedule.
  // first_group is the cycle of its first group at wt_disp.
  function automatic Headline add_headline(int lane, int first_group, int counts[$], int hold_pct,
                                           bit trunc, int forced[$]);
    /*verilator no_inline_task*/
    Headline h;
    int beats;
    int pos;
    int group_n[$];
    bit hold[$];
    h = new();
    h.id = headlines.size();
    h.lane = lane;
    h.story = story_counter % 256;
    story_counter++;
    h.image = (force_image >= 0) ? force_image : rnd(2);
    h.trunc = trunc;
    h.slow_window[1] = slow_next;
    if (slow_every) for (int k = 0; k < 16; k++) h.slow_window[k] = 1'b1;
    beats = counts.size();
    pos = 0;
    for (int b = 0; b < beats; b++) begin
      for (int j = 0; j < counts[b]; j++) begin
        h.sym[pos]  = (pos < forced.size() && forced[pos] >= 0) ? forced[pos] : pick_symbol();
        h.beat[pos] = first_group - ARRIVE + b;
        pos++;
      end
    end
    h.n = pos;
    h.last_beat = first_group - ARRIVE + beats - 1;
    h.last_group_empty = 1'b0;

    // a beat's last symbol may wait for the next group, keeping its own stamp
    for (int b = 0; b < beats; b++) hold.push_back(1'b0);
    for (int b = 0; b < beats - 1; b++) begin
      int next_own;
      next_own = counts[b+1];
      if (counts[b] >= 1 && next_own <= 7 && rnd(100) < hold_pct) hold[b] = 1'b1;
    end

    pos = 0;
    for (int b = 0; b < beats; b++) begin
      wt_sym_group_t g;
      int c;
      int slot;
      int held_pos;
      c = first_group + b;
      g = '0;
      slot = 0;
      if (b > 0 && hold[b-1]) begin
        held_pos = pos - 1;  // already numbered below
      end
      // symbols in this group: held one from the previous beat, then own ones
      if (b > 0 && hold[b-1]) begin
        g.valid[slot] = 1'b1;
        g.symbol[slot] = wt_sym_t'(h.sym[held_pos]);
        g.stamp[slot] = stamp_of(h.beat[held_pos]);
        h.arrive[held_pos] = c;
        slot++;
      end
      for (int j = 0; j < counts[b]; j++) begin
        if (hold[b] && j == counts[b] - 1) begin
          pos++;
          continue;
        end
        g.valid[slot]  = 1'b1;
        g.symbol[slot] = wt_sym_t'(h.sym[pos]);
        g.stamp[slot]  = stamp_of(h.beat[pos]);
        h.arrive[pos]  = c;
        slot++;
        pos++;
      end
      g.start = (b == 0);
      g.last = (b == beats - 1);
      g.trunc = g.last && trunc;
      g.last_stamp = g.last ? stamp_of(h.last_beat) : '0;
      g.story = wt_story_t'(h.story);
      if (g.last && slot == 0) h.last_group_empty = 1'b1;
      sched_sym[lane][c] = g;
    end

    // story record four cycles ahead of the first group
    begin
      wt_story_rec_t r;
      r = '0;
      r.valid = 1'b1;
      r.lane = 1'(lane);
      r.story = wt_story_t'(h.story);
      r.feed = wt_feed_t'(lane + 1);
      r.seq = 64'(h.id);
      r.story_id = 64'(h.id * 3);
      r.ver.image = 1'(h.image);
      r.hl_length = 9'(h.n);
      r.tod_frame = {32'(h.id + 7), 32'(h.id * 5 + 1)};
      sched_story[lane][first_group-4] = r;
    end

    compute_hits(h);
    make_windows(h, first_group, beats, hold);
    make_beats(h);
    headlines.push_back(h);
    lane_free_at[lane] = first_group + beats - 1 + 13 - 4;
    return h;
  endfunction

  function automatic void make_windows(Headline h, int first_group, int beats, bit hold[$]);
    /*verilator no_inline_task*/
    int pos;
    int end_pos;
    Win order[$];
    end_pos = h.n - 1;
    for (int k = 0; k < 16; k++) h.win[k] = null;
    pos = 0;
    for (int b = 0; b < beats; b++) begin
      int c;
      int lo;
      int n;
      bit last_group;
      int warm_k;
      c  = first_group + b;
      // positions in group b
      lo = pos;
      n  = 0;
      for (int p = 0; p < h.n; p++) if (h.arrive[p] == c) n++;
      if (n > 0) begin
        lo = h.n;
        for (int p = 0; p < h.n; p++) if (h.arrive[p] == c && p < lo) lo = p;
      end
      pos = lo + n;
      last_group = (b == beats - 1);
      warm_k = -1;
      for (int p = lo; p < lo + n; p++) begin
        if (p % 16 == 1) begin
          int k;
          k = p / 16 + 1;
          if (k <= 15 && !(last_group && end_pos < 16 * k)) warm_k = k;
        end
      end
      if (warm_k > 0) begin
        Win w;
        w = new_win(h, warm_k);
        w.expect_load = c + 1;
        order.push_back(w);
      end
      if (n > 0 && lo == 0) begin
        Win w;
        w = new_win(h, 0);
        w.expect_load = (warm_k > 0) ? c + 2 : c + 1;
        order.push_back(w);
      end
    end
    foreach (order[i]) expect_loads[h.lane].push_back(order[i]);
  endfunction

  function automatic Win new_win(Headline h, int k);
    /*verilator no_inline_task*/
    Win w;
    w = new();
    w.lane = h.lane;
    w.hl = h.id;
    w.k = k;
    w.warm = (k > 0);
    w.first_pos = (k == 0) ? 0 : 16 * k - 15;
    w.last_pos = (k == 0) ? 15 : 16 * k + 15;
    if (w.last_pos > h.n - 1) w.last_pos = h.n - 1;
    w.report_first = 16 * k;
    w.report_last  = (16 * k + 15 < h.n - 1) ? 16 * k + 15 : h.n - 1;
    if (w.report_last < w.report_first) w.report_last = -1;
    w.slow   = h.slow_window[k];
    h.win[k] = w;
    return w;
  endfunction

  function automatic void make_beats(Headline h);
    /*verilator no_inline_task*/
    BeatExp cur;
    bit first;
    first = 1'b1;
    cur   = null;
    for (int p = 0; p < h.n; p++) begin
      if (cur == null || cur.beat != h.beat[p]) begin
        if (cur != null) push_beat(h, cur);
        cur = new();
        cur.h = h;
        cur.beat = h.beat[p];
        cur.first_pos = p;
        cur.count = 0;
        cur.start = first;
        first = 1'b0;
      end
      cur.count++;
    end
    if (cur != null && cur.beat == h.last_beat) begin
      cur.last = 1'b1;
      push_beat(h, cur);
    end else begin
      BeatExp e;
      if (cur != null) push_beat(h, cur);
      e = new();
      e.h = h;
      e.beat = h.last_beat;
      e.first_pos = 0;
      e.count = 0;
      e.start = first;
      e.last = 1'b1;
      push_beat(h, e);
    end
  endfunction

  function automatic void push_beat(Headline h, BeatExp e);
    /*verilator no_inline_task*/
    expect_map[h.lane].push_back(e);
    expect_release[h.lane].push_back(e);
  endfunction

  // TRAFFIC GENERATORS
  typedef enum int {
    SHAPE_RANDOM,
    SHAPE_DENSE,
    SHAPE_SHORT
  } shape_e;

  function automatic void shape_counts(shape_e shape, int length, ref int counts[$],
                                       output int hold_pct, output bit trunc);
    /*verilator no_inline_task*/
    int total;
    counts.delete();
    hold_pct = 0;
    trunc = 1'b0;
    case (shape)
      SHAPE_DENSE: begin
        total = 0;
        while (total < length) begin
          int c;
          c = (length - total > 8) ? 8 : length - total;
          counts.push_back(c);
          total += c;
        end
      end
      SHAPE_SHORT: begin
        int a;
        a = 1 + rnd(13);
        if (a > 8 || rnd(2) == 1) begin
          int first;
          first = (a > 8) ? a - 8 + rnd(17 - a) : rnd(a + 1);
          if (first > 8) first = 8;
          counts.push_back(first);
          counts.push_back(a - first);
        end else begin
          counts.push_back(a);
        end
      end
      default: begin
        int beats;
        beats = 1 + ((rnd(4) == 0) ? rnd(33) : rnd(8));
        total = 0;
        for (int b = 0; b < beats; b++) begin
          int c;
          c = (rnd(3) == 0) ? rnd(9) : 8;
          if (total + c > 256) c = 256 - total;
          counts.push_back(c);
          total += c;
        end
        if (rnd(6) == 0) counts.push_back(0);  // the last beat carries no symbol
        hold_pct = 20;
        trunc = rnd(10) == 0;
      end
    endcase
  endfunction

  // Fills both lanes from cycle `from` with `count` headlines each; returns the last cycle used.
  function automatic int add_traffic(int from, int count, shape_e shape, int length, int gap_extra);
    /*verilator no_inline_task*/
    int last_cycle;
    int empty_forced[$];
    last_cycle = from;
    lane_free_at[0] = (lane_free_at[0] > from) ? lane_free_at[0] : from;
    lane_free_at[1] = (lane_free_at[1] > from) ? lane_free_at[1] : from;
    for (int i = 0; i < count; i++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int counts[$];
        int hold_pct;
        bit trunc;
        int start;
        Headline h;
        shape_counts(shape, length, counts, hold_pct, trunc);
        start = lane_free_at[lane] + 4 + rnd(gap_extra + 1);
        if (start + counts.size() + 2 >= NCYC) return last_cycle;
        h = add_headline(lane, start, counts, hold_pct, trunc, empty_forced);
        if (start + counts.size() > last_cycle) last_cycle = start + counts.size();
      end
    end
    return last_cycle;
  endfunction

  // DEPTH-2 REFERENCE
  logic [63:0] ref_mask[2][64];
  int ref_base[2][64];
  wt_twr_t twr_queue[$];
  int twr_flip_at = -1;

  // writes go to the shadow image named by ver when each record is driven
  function automatic void queue_d2_image();
    /*verilator no_inline_task*/
    for (int p = 0; p < 64; p++) begin
      wt_twr_t w;
      logic [63:0] mask;
      mask = {rnd32(), rnd32()};
      if (rnd(5) == 0) mask = '0;
      if (rnd(5) == 0) mask = '1;
      w = '0;
      w.valid = 1'b1;
      w.table_id = WT_TBL_D2;
      w.addr = 16'(p * 2);
      w.data = mask;
      twr_queue.push_back(w);
      w.addr = 16'(p * 2 + 1);
      w.data = 64'(rnd(1024));
      twr_queue.push_back(w);
    end
  endfunction

  function automatic void ref_d2(int image, int prev, bit prev_valid, int s, output bit hit,
                                 output int state);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    for (int i = 0; i < s; i++) if (ref_mask[image][prev][i]) n++;
    hit   = prev_valid && ref_mask[image][prev][s];
    state = (ref_base[image][prev] + n) % 1024;
  endfunction

  // SCAN MODEL
  int ctx_state[CONTEXTS];  // 0 idle, 1 stepping, 2 finished and waiting for its free pulse
  Win ctx_win[CONTEXTS];
  int ctx_loaded_at[CONTEXTS];
  int ctx_next[CONTEXTS];
  int ctx_sym[CONTEXTS][31];
  bit ctx_valid[CONTEXTS][31];
  bit ctx_last[CONTEXTS][31];
  int ctx_free_at[CONTEXTS];
  bit buf_written[BUFFERS][16];
  wt_out_list_t buf_outs[BUFFERS][16];
  Win buf_owner[BUFFERS];
  int linger = 0;  // extra cycles a finished context stays busy

  class ResultWrite;
    int at;
    int ctx;
    int rbuf;
    int position;
    wt_out_list_t outs;
    Win w;
  endclass
  ResultWrite result_queue[$];

  function automatic wt_out_list_t model_outs(int c, int offset);
    /*verilator no_inline_task*/
    wt_out_list_t outs;
    int n;
    outs = '0;
    n = 0;
    for (int i = 0; i < KWS; i++) begin
      bit match;
      if (kw_len[i] > offset + 1) continue;
      match = 1'b1;
      for (int j = 0; j < kw_len[i]; j++) begin
        if (ctx_sym[c][offset-kw_len[i]+1+j] != kw_sym[i][j]) match = 1'b0;
      end
      if (match && n < 4) begin
        outs[n].valid = 1'b1;
        outs[n].id = wt_kw_t'(kw_id[i]);
        n++;
      end
    end
    return outs;
  endfunction

  // MEASUREMENTS
  int max_warm_latency = 0;
  int max_cold_latency = 0;
  int peak_contexts = 0;
  int peak_buffers = 0;
  int releases_checked = 0;
  int maps_checked = 0;
  int symbols_checked = 0;
  int d2_hits_checked = 0;
  int late_expected = 0;
  int late_events = 0;
  int late_counted = 0;
  int lost_windows = 0;
  int nocontext_events = 0;
  int nocontext_counted = 0;
  int dummies = 0;
  int early_frees = 0;
  bit strict = 1'b1;
  int waited_loads = 0;  // window 0 loaded after waiting for a context
  int disp_events = 0;
  int eq_events = 0;
  int disp_dropped = 0;
  int eq_dropped = 0;
  int nocontext_total = 0;
  int late_total = 0;
  int disp_dropped_all = 0;
  int eq_dropped_all = 0;
  int records_checked = 0;
  int dropped_base = 0;
  wt_event_t nocontext_records[$];
  Win lost_list[$];
  wt_kw_set_t seen_expect[2];
  int busy_from[2];  // cycles in which wt_disp must report the lane's image busy
  int busy_to[2];
  int busy_image[2];
  int busy_checked = 0;

  // MONITOR AND MODEL
  int cyc = 0;
  wt_res_data_t [1:0][1:0] res_data_next;
  logic [63:0] ctx_free_next;

  class MapSeen;
    int at;
    int lane;
    wt_beat_map_t map;
    BeatExp e;
  endclass
  MapSeen map_queue[$];

  function automatic Win window_of(Headline h, int pos);
    return h.win[pos/16];
  endfunction

  function automatic void check_map(MapSeen m);
    /*verilator no_inline_task*/
    BeatExp  e;
    Headline h;
    e = m.e;
    h = e.h;
    if (m.map.stamp != stamp_of(
            e.beat
        ) || m.map.story != wt_story_t'(h.story) || m.map.start != e.start ||
            m.map.last != e.last || m.map.trunc != (e.last && h.trunc)) begin
      fail($sformatf(
           "lane %0d beat map header: got stamp %h start %0d last %0d, want %h %0d %0d",
           m.lane,
           m.map.stamp,
           m.map.start,
           m.map.last,
           stamp_of(
               e.beat
           ),
           e.start,
           e.last
           ));
    end
    if (m.at > e.beat + REL - 4) fail($sformatf("beat map entry too late at %0d", m.at));
    for (int part = 0; part < 2; part++) begin
      int ka;
      int lo;
      int hi;
      Win w;
      logic [15:0] mask;
      bit valid;
      bit free;
      valid = 1'b0;
      if (e.count > 0) begin
        ka = e.first_pos / 16 + part;
        lo = (part == 0) ? e.first_pos : 16 * ka;
        hi = e.first_pos + e.count - 1;
        if (hi > 16 * ka + 15) hi = 16 * ka + 15;
        if (lo <= hi && ka <= (e.first_pos + e.count - 1) / 16) begin
          w = h.win[ka];
          if (w == null) fail("beat names a window that was never expected");
          else if (w.loaded) begin
            valid = 1'b1;
            mask  = '0;
            for (int p = lo; p <= hi; p++) mask[p%16] = 1'b1;
            free = (hi == w.report_last);
            if (m.map.part[part].rbuf != 7'(w.rbuf) || m.map.part[part].positions != mask ||
                m.map.part[part].free != free) begin
              fail($sformatf(
                   "lane %0d beat %h part %0d: rbuf %0d/%0d mask %h/%h free %0d/%0d",
                   m.lane,
                   m.map.stamp,
                   part,
                   m.map.part[part].rbuf,
                   w.rbuf,
                   m.map.part[part].positions,
                   mask,
                   m.map.part[part].free,
                   free
                   ));
            end
          end
        end
      end
      if (m.map.part[part].valid != valid) begin
        fail($sformatf(
             "lane %0d beat %h part %0d valid %0d, want %0d",
             m.lane,
             m.map.stamp,
             part,
             m.map.part[part].valid,
             valid
             ));
      end
    end
    maps_checked++;
  endfunction

  function automatic void observe(int n);
    /*verilator no_inline_task*/
    int busy_contexts;
    int busy_buffers;

    // releases
    for (int lane = 0; lane < 2; lane++) begin
      if (release_beat[lane].valid) begin
        BeatExp e;
        wt_kw_set_t want;
        bit late;
        if (expect_release[lane].size() == 0) begin
          fail($sformatf("lane %0d unexpected release", lane));
          continue;
        end
        e = expect_release[lane].pop_front();
        want = '0;
        late = 1'b0;
        for (int p = e.first_pos; p < e.first_pos + e.count; p++) begin
          Win w;
          w = window_of(e.h, p);
          if (w == null || !w.loaded) continue;
          if (w.slow) begin
            late = 1'b1;
            continue;
          end
          for (int i = 0; i < e.h.hit_n[p]; i++) want[e.h.hit_id[p][i]] = 1'b1;
          if (p == w.report_last) w.final_released = 1'b1;
        end
        for (int p = e.first_pos; p < e.first_pos + e.count; p++) begin
          Win w;
          w = window_of(e.h, p);
          if (w != null && w.slow && p == w.report_last) w.final_released = 1'b1;
        end
        if (late) late_expected++;
        seen_expect[lane] = e.start ? want : (seen_expect[lane] | want);
        if (n != e.beat + REL) begin
          fail($sformatf(
               "lane %0d release of beat %0d at %0d, want %0d", lane, e.beat, n, e.beat + REL));
        end
        if (release_beat[lane].stamp != stamp_of(
                e.beat
            ) || release_beat[lane].story != wt_story_t'(e.h.story) ||
                release_beat[lane].start != e.start || release_beat[lane].last != e.last ||
                release_beat[lane].trunc != (e.last && e.h.trunc)) begin
          fail($sformatf("lane %0d release header mismatch at %0d", lane, n));
        end
        if (release_beat[lane].released != want) begin
          fail($sformatf(
               "lane %0d release at %0d: released %h, want %h",
               lane,
               n,
               release_beat[lane].released,
               want
               ));
        end
        if (release_beat[lane].seen != seen_expect[lane]) begin
          fail($sformatf("lane %0d release at %0d: seen mismatch", lane, n));
        end
        releases_checked++;
      end
    end

    // buffer frees from wt_eq
    for (int b = 0; b < 128; b++) begin
      if (rbuf_free[b]) begin
        if (b >= BUFFERS || buf_owner[b] == null) begin
          fail($sformatf("free of idle buffer %0d", b));
        end else begin
          if (!buf_owner[b].final_released) begin
            fail($sformatf("buffer %0d freed before its last position was released", b));
          end
          buf_owner[b] = null;
        end
      end
    end

    // beat map entries, checked once window outcomes are settled
    for (int lane = 0; lane < 2; lane++) begin
      if (beat_map[lane].valid) begin
        MapSeen m;
        m = new();
        m.at = n;
        m.lane = lane;
        m.map = beat_map[lane];
        if (expect_map[lane].size() == 0) begin
          fail($sformatf("lane %0d unexpected beat map entry", lane));
        end else begin
          m.e = expect_map[lane].pop_front();
          map_queue.push_back(m);
        end
      end
    end
    while (map_queue.size() > 0 && map_queue[0].at + 20 <= n) check_map(map_queue.pop_front());

    // context loads
    for (int lane = 0; lane < 2; lane++) begin
      if (ctx_load[lane].valid) begin
        Win w;
        int c;
        int b;
        w = null;
        for (int i = 0; i < expect_loads[lane].size(); i++) begin
          Win x;
          x = expect_loads[lane][i];
          if (x.loaded || x.lost || x.warm != ctx_load[lane].warm) continue;
          if (x.expect_load == n || (!strict && !x.warm && x.expect_load < n)) begin
            w = x;
            if (x.expect_load < n) waited_loads++;
            break;
          end
        end
        if (w == null) begin
          fail($sformatf(
               "lane %0d load at %0d (warm %0d) matches no window", lane, n, ctx_load[lane].warm));
          continue;
        end
        c = int'(ctx_load[lane].ctx);
        b = int'({ctx_load[lane].ctx[5:1], ctx_load[lane].rbuf});
        if (c >= CONTEXTS || ctx_state[c] != 0) fail($sformatf("load of busy context %0d", c));
        if (b >= BUFFERS) begin
          fail($sformatf("load names buffer %0d outside the array", b));
        end else if (buf_owner[b] != null) begin
          Win o;
          o = buf_owner[b];
          if (!(o.report_last < 0 && o.finished && o.pending_results == 0)) begin
            fail($sformatf(
                 "load of buffer %0d still held by lane %0d headline %0d window %0d",
                 b,
                 o.lane,
                 o.hl,
                 o.k
                 ));
          end else begin
            early_frees++;
          end
        end
        if (int'(ctx_load[lane].image) != headlines[w.hl].image) fail("load image mismatch");
        w.loaded = 1'b1;
        w.ctx = c;
        w.rbuf = b;
        ctx_state[c] = 1;
        ctx_win[c] = w;
        ctx_loaded_at[c] = n;
        ctx_next[c] = 0;
        for (int i = 0; i < 31; i++) ctx_valid[c][i] = 1'b0;
        if (b < BUFFERS) begin
          buf_owner[b] = w;
          for (int i = 0; i < 16; i++) buf_written[b][i] = 1'b0;
        end
      end
    end
    if (ctx_load[0].valid && ctx_load[1].valid && ctx_load[0].ctx == ctx_load[1].ctx) begin
      fail("both lanes loaded one context");
    end

    // windows that never got their load
    for (int lane = 0; lane < 2; lane++) begin
      while (expect_loads[lane].size() > 0) begin
        Win x;
        x = expect_loads[lane][0];
        if (x.loaded) begin
          void'(expect_loads[lane].pop_front());
        end else if (n > x.expect_load + (x.warm ? 0 : W0_WAIT_MAX + 3)) begin
          if (strict) begin
            fail($sformatf(
                 "lane %0d headline %0d window %0d never loaded (due %0d)",
                 lane,
                 x.hl,
                 x.k,
                 x.expect_load
                 ));
          end
          x.lost = 1'b1;
          lost_windows++;
          lost_list.push_back(x);
          void'(expect_loads[lane].pop_front());
        end else begin
          break;
        end
      end
    end

    // model steps, then this cycle's writes land
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_state[c] == 1 && (n % 2) == (c % 2) && n > ctx_loaded_at[c] &&
          ctx_valid[c][ctx_next[c]]) begin
        Win w;
        int o;
        bit final_step;
        o = ctx_next[c];
        w = ctx_win[c];
        final_step = ctx_last[c][o] || o == (w.warm ? 30 : 15);
        if (!w.warm || o >= 15) begin
          ResultWrite r;
          r = new();
          r.at = n + (w.slow ? 90 : 2);
          r.ctx = c;
          r.rbuf = w.rbuf;
          r.position = w.warm ? o - 15 : o;
          r.outs = model_outs(c, o);
          r.w = w;
          w.pending_results++;
          result_queue.push_back(r);
        end
        ctx_next[c] = o + 1;
        if (final_step) begin
          ctx_state[c]   = 2;
          ctx_free_at[c] = n + 1 + linger;
        end
      end
    end

    for (int lane = 0; lane < 2; lane++) begin
      for (int port = 0; port < 3; port++) begin
        wt_win_write_t wr;
        Win w;
        Headline h;
        wr = win_write[lane][port];
        if (!wr.valid) continue;
        if (int'(wr.ctx) >= CONTEXTS || ctx_state[wr.ctx] != 1) begin
          fail($sformatf("write to context %0d that is not stepping", wr.ctx));
          continue;
        end
        w = ctx_win[wr.ctx];
        h = headlines[w.hl];
        if (w.lane != lane) fail("write from the wrong lane");
        for (int j = 0; j < 8; j++) begin
          int off;
          int pos;
          if (!wr.sym[j].valid) continue;
          off = int'(wr.first) + j;
          pos = w.first_pos + off;
          if (off > 30 || ctx_valid[wr.ctx][off]) begin
            fail($sformatf("window offset %0d written twice or out of range", off));
            continue;
          end
          ctx_valid[wr.ctx][off] = 1'b1;
          ctx_sym[wr.ctx][off]   = int'(wr.sym[j].symbol);
          ctx_last[wr.ctx][off]  = wr.sym[j].last;
          if (pos == h.n) begin
            // end mark after a headline whose last group was empty
            dummies++;
            if (!h.last_group_empty || !wr.sym[j].last) fail("unexpected end mark write");
            w.got_last = 1'b1;
            continue;
          end
          if (pos > w.last_pos) begin
            fail($sformatf("write past the window end: pos %0d", pos));
            continue;
          end
          if (int'(wr.sym[j].symbol) != h.sym[pos]) begin
            fail($sformatf(
                 "lane %0d hl %0d pos %0d: symbol %0d, want %0d",
                 lane,
                 w.hl,
                 pos,
                 wr.sym[j].symbol,
                 h.sym[pos]
                 ));
          end
          begin
            bit hit;
            int state;
            ref_d2(h.image, (pos > 0) ? h.sym[pos-1] : 0, pos > 0, h.sym[pos], hit, state);
            if (wr.sym[j].d2_valid != hit || (hit && int'(wr.sym[j].d2_state) != state)) begin
              fail($sformatf(
                   "hl %0d pos %0d depth-2 %0d/%0d, want %0d/%0d",
                   w.hl,
                   pos,
                   wr.sym[j].d2_valid,
                   wr.sym[j].d2_state,
                   hit,
                   state
                   ));
            end
            if (hit) d2_hits_checked++;
          end
          // the headline's last symbol may go out unmarked when its end came in an empty group
          begin
            bit must;
            bit may;
            int natural_end;
            natural_end = (w.k == 0) ? 15 : 16 * w.k + 15;
            may = (pos == w.last_pos);
            must = may && ((pos == natural_end) || !h.last_group_empty);
            if ((must && !wr.sym[j].last) || (!may && wr.sym[j].last)) begin
              fail($sformatf(
                   "hl %0d window %0d pos %0d last flag %0d", w.hl, w.k, pos, wr.sym[j].last));
            end
            if (wr.sym[j].last) w.got_last = 1'b1;
          end
          if (w.warm) begin
            if (n - h.arrive[pos] > max_warm_latency) max_warm_latency = n - h.arrive[pos];
          end else begin
            if (n - h.arrive[pos] > max_cold_latency) max_cold_latency = n - h.arrive[pos];
          end
          if (strict && w.warm && n - h.arrive[pos] != 1) begin
            fail($sformatf("warm window symbol written %0d cycles after arrival", n - h.arrive[pos]
                 ));
          end
          symbols_checked++;
        end
      end
    end

    // result writes and reads: reads see the buffers before this cycle's writes
    for (int lane = 0; lane < 2; lane++) begin
      for (int port = 0; port < 2; port++) begin
        res_data_next[lane][port] = res_data[lane][port];
        if (res_read[lane][port].valid) begin
          int b;
          b = int'(res_read[lane][port].rbuf);
          res_data_next[lane][port] = '0;
          if (b < BUFFERS) begin
            for (int i = 0; i < 16; i++) begin
              res_data_next[lane][port].written[i] = buf_written[b][i];
              res_data_next[lane][port].outs[i] = buf_outs[b][i];
            end
          end
        end
      end
    end
    for (int i = result_queue.size() - 1; i >= 0; i--) begin
      ResultWrite r;
      r = result_queue[i];
      if (r.at != n) continue;
      r.w.pending_results--;
      if (buf_owner[r.rbuf] == r.w) begin
        if (buf_written[r.rbuf][r.position]) fail("result position written twice");
        buf_written[r.rbuf][r.position] = 1'b1;
        buf_outs[r.rbuf][r.position] = r.outs;
      end else if (!r.w.slow) begin
        fail($sformatf("result write into buffer %0d after it left its window", r.rbuf));
      end
      result_queue.delete(i);
    end

    // context frees
    ctx_free_next = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_state[c] == 2 && ctx_free_at[c] == n + 1) ctx_free_next[c] = 1'b1;
      if (ctx_state[c] == 2 && ctx_free_at[c] == n) begin
        Win w;
        w = ctx_win[c];
        ctx_state[c] = 0;
        w.finished = 1'b1;
        for (int p = w.first_pos; p <= w.last_pos; p++) begin
          if (!ctx_valid[c][p-w.first_pos]) begin
            fail($sformatf("hl %0d window %0d finished without position %0d", w.hl, w.k, p));
          end
        end
        if (!w.got_last) fail("window finished without a last mark");
      end
    end

    // events and counters
    if (disp_event.valid) begin
      disp_events++;
      if (disp_event.event_rec.kind == WT_EV_NO_CONTEXT) begin
        nocontext_events++;
        nocontext_records.push_back(disp_event.event_rec);
      end else begin
        fail("wt_disp event of an unexpected kind");
      end
    end
    if (eq_event.valid) begin
      eq_events++;
      if (eq_event.event_rec.kind == WT_EV_LATE_HIT) late_events++;
      else fail("wt_eq event of an unexpected kind");
    end
    nocontext_counted += int'(disp_count[WT_CNT_NO_CONTEXT]);
    late_counted += int'(eq_count[WT_CNT_LATE_HIT]);
    nocontext_total += int'(disp_count[WT_CNT_NO_CONTEXT]);
    late_total += int'(eq_count[WT_CNT_LATE_HIT]);
    disp_dropped += int'(disp_count[WT_CNT_EVENTS_DROPPED]);
    eq_dropped += int'(eq_count[WT_CNT_EVENTS_DROPPED]);
    disp_dropped_all += int'(disp_count[WT_CNT_EVENTS_DROPPED]);
    eq_dropped_all += int'(eq_count[WT_CNT_EVENTS_DROPPED]);
    for (int i = 0; i < WT_COUNTERS; i++) begin
      if (i != WT_CNT_NO_CONTEXT && i != WT_CNT_EVENTS_DROPPED && disp_count[i] != '0) begin
        fail($sformatf("wt_disp counts counter %0d", i));
      end
      if (i != WT_CNT_LATE_HIT && i != WT_CNT_EVENTS_DROPPED && eq_count[i] != '0) begin
        fail($sformatf("wt_eq counts counter %0d", i));
      end
    end

    // image in use from the story record to the headline's last group
    for (int lane = 0; lane < 2; lane++) begin
      if (sched_story[lane][n].valid) begin
        busy_from[lane] = n + 1;
        busy_to[lane] = NCYC;
        busy_image[lane] = int'(sched_story[lane][n].ver.image);
      end
      if (sched_sym[lane][n].last) busy_to[lane] = n;
      if (n >= busy_from[lane] && n <= busy_to[lane]) begin
        if (!disp_busy.image[busy_image[lane]]) begin
          fail($sformatf(
               "lane %0d image %0d in use but not reported busy at %0d", lane, busy_image[lane], n
               ));
        end
        busy_checked++;
      end
    end

    // occupancy
    busy_contexts = 0;
    busy_buffers  = 0;
    for (int c = 0; c < CONTEXTS; c++) if (ctx_state[c] != 0) busy_contexts++;
    for (int b = 0; b < BUFFERS; b++) begin
      if (buf_owner[b] != null && !(buf_owner[b].report_last < 0 && buf_owner[b].finished &&
                                    buf_owner[b].pending_results == 0))
        busy_buffers++;
    end
    if (busy_contexts > peak_contexts) peak_contexts = busy_contexts;
    if (busy_buffers > peak_buffers) peak_buffers = busy_buffers;
  endfunction

  function automatic void clear_model();
    /*verilator no_inline_task*/
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_state[c] = 0;
      ctx_win[c]   = null;
    end
    for (int b = 0; b < BUFFERS; b++) buf_owner[b] = null;
    result_queue.delete();
    map_queue.delete();
    for (int lane = 0; lane < 2; lane++) begin
      expect_map[lane].delete();
      expect_release[lane].delete();
      expect_loads[lane].delete();
      seen_expect[lane] = '0;
      busy_from[lane] = NCYC;
      busy_to[lane] = 0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      for (int c = 0; c < NCYC; c++) begin
        sched_sym[lane][c]   = '0;
        sched_story[lane][c] = '0;
      end
    end
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 64; p++) begin
        ref_mask[i][p] = '0;
        ref_base[i][p] = 0;
      end
    end
    twr_queue.delete();
    res_data_next = '0;
    ctx_free_next = '0;
    disp_events = 0;
    eq_events = 0;
    disp_dropped = 0;
    eq_dropped = 0;
    nocontext_total = 0;
    late_total = 0;
    nocontext_records.delete();
    lost_list.delete();
    dropped_base = 0;
  endfunction

  // EVENT ACCOUNTING
  // Every counted event leaves its unit or is counted as dropped, once the unit is idle.
  function automatic void check_event_balance(string where);
    /*verilator no_inline_task*/
    if (disp_events + disp_dropped != nocontext_total) begin
      fail($sformatf("%s: wt_disp %0d events and %0d dropped for %0d counted",
                     where, disp_events, disp_dropped, nocontext_total));
    end
    if (eq_events + eq_dropped != late_total) begin
      fail($sformatf("%s: wt_eq %0d events and %0d dropped for %0d counted",
                     where, eq_events, eq_dropped, late_total));
    end
  endfunction

  function automatic wt_event_t nocontext_record(Win w);
    /*verilator no_inline_task*/
    wt_event_t r;
    Headline h;
    h = headlines[w.hl];
    r = '0;
    r.kind = WT_EV_NO_CONTEXT;
    r.lane = 1'(w.lane);
    r.feed = wt_feed_t'(w.lane + 1);
    r.story = wt_story_t'(h.story);
    r.cycle = stamp_of(h.beat[w.first_pos]);
    r.seq = 64'(h.id);
    r.story_id = 64'(h.id * 3);
    r.tod_frame = {32'(h.id + 7), 32'(h.id * 5 + 1)};
    return r;
  endfunction

  // Each NO_CONTEXT record names one lost window; the lost windows left over are the dropped
  // records.
  function automatic void match_nocontext(string where);
    /*verilator no_inline_task*/
    int unmatched;
    unmatched = 0;
    foreach (nocontext_records[i]) begin
      int hit;
      wt_event_t seen;
      hit = -1;
      // The delay field is left out: wt_disp gives window 0's wait there, which the
      // specification does not list for NO_CONTEXT.
      seen = nocontext_records[i];
      seen.delay = '0;
      foreach (lost_list[j]) begin
        if (nocontext_record(lost_list[j]) == seen) begin
          hit = j;
          break;
        end
      end
      if (hit < 0) begin
        unmatched++;
        if (unmatched <= 4) begin
          wt_event_t r;
          r = nocontext_records[i];
          $display("  record %h", r);
          fail($sformatf(
               "%s: NO_CONTEXT record lane %0d feed %0d story %0d cycle %h seq %0d id %0d frame %h matches no lost window",
               where, r.lane, r.feed, r.story, r.cycle, r.seq, r.story_id, r.tod_frame));
          foreach (lost_list[j]) begin
            if (lost_list[j].hl == int'(r.seq)) begin
              $display("  lost window %0d: want %h", lost_list[j].k, nocontext_record(lost_list[j]));
            end
          end
        end
      end else begin
        lost_list.delete(hit);
        records_checked++;
      end
    end
    if (unmatched == 0 && lost_list.size() != disp_dropped - dropped_base) begin
      fail($sformatf("%s: %0d lost windows without a record, %0d records dropped",
                     where, lost_list.size(), disp_dropped - dropped_base));
    end
    dropped_base = disp_dropped;
    nocontext_records.delete();
    lost_list.delete();
  endfunction

  // DRIVE
  always @(negedge clk) begin
    cycle16 <= stamp_of(cyc);
    if (cyc < NCYC) begin
      sym   <= {sched_sym[1][cyc], sched_sym[0][cyc]};
      story <= {sched_story[1][cyc], sched_story[0][cyc]};
    end
    res_data <= res_data_next;
    ctx_free <= ctx_free_next;
    twr <= '0;
    if (rst_n && twr_queue.size() > 0) begin
      wt_twr_t w;
      w = twr_queue.pop_front();
      twr <= w;
      // a record with an address outside the table is ignored
      if (w.addr < 16'd128) begin
        if (w.addr[0]) ref_base[!ver.image][w.addr[6:1]] = int'(w.data[9:0]);
        else ref_mask[!ver.image][w.addr[6:1]] = w.data;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) observe(cyc);
    cyc = cyc + 1;
    if (cyc >= NCYC + 500) begin
      $display("FAIL tb_wt_dispeq: watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

  // PHASES
  task automatic wait_until(int c);
    /*verilator no_inline_task*/
    while (cyc < c) @(posedge clk);
  endtask

  task automatic load_images();
    /*verilator no_inline_task*/
    // image 1 first while image 0 is active, then the other way round
    ver = '0;
    queue_d2_image();
    while (twr_queue.size() > 0) @(posedge clk);
    @(posedge clk);
    ver.image = 1'b1;
    @(posedge clk);
    queue_d2_image();
    while (twr_queue.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic drain();
    /*verilator no_inline_task*/
    int guard;
    guard = 0;
    while ((expect_release[0].size() > 0 || expect_release[1].size() > 0 ||
            result_queue.size() > 0 || map_queue.size() > 0) && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    repeat (8) @(posedge clk);
    if (guard >= 4000) fail("traffic did not drain");
  endtask

  task automatic check_idle(string where);
    /*verilator no_inline_task*/
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_state[c] != 0) fail($sformatf("%s: context %0d still busy", where, c));
    end
    if (disp_busy.image != '0) fail($sformatf("%s: wt_disp still reports an image busy", where));
  endtask

  // OUT-OF-RANGE RECORDS
  // Symbol 0 gets no mask bit and symbol 63 every mask bit in both images. Records at addresses
  // past the table that would alias onto those entries (128 and 129 onto symbol 0, 0xFFFE and
  // 0xFFFF onto symbol 63) follow, and must be ignored. Headlines that put symbols 0 and 63
  // before every other symbol then check each lookup against the model.
  function automatic void queue_d2(int addr, logic [63:0] data);
    /*verilator no_inline_task*/
    wt_twr_t w;
    w = '0;
    w.valid = 1'b1;
    w.table_id = WT_TBL_D2;
    w.addr = 16'(addr);
    w.data = data;
    twr_queue.push_back(w);
  endfunction

  task automatic d2_range();
    /*verilator no_inline_task*/
    int outside[8] = '{128, 129, 16'hfffe, 16'hffff, 130, 255, 16'h0100, 16'h8001};
    for (int image = 0; image < 2; image++) begin
      queue_d2(0, '0);
      queue_d2(1, 64'd5);
      queue_d2(126, '1);
      queue_d2(127, 64'd7);
      foreach (outside[i]) queue_d2(outside[i], outside[i][0] ? 64'(1000 - i) : '1);
      queue_d2(128, '0);
      queue_d2(16'hffff, 64'd3);
      while (twr_queue.size() > 0) @(posedge clk);
      repeat (2) @(posedge clk);
      ver.image = !ver.image;
      @(posedge clk);
    end
    for (int round = 0; round < 12; round++) begin
      int counts[$];
      int forced[$];
      int start;
      for (int b = 0; b < 6; b++) counts.push_back(8);
      for (int p = 0; p < 48; p++) begin
        forced.push_back((p % 2 == 1) ? 1 + rnd(62) : (p % 4 == 0) ? 0 : 63);
      end
      start = cyc + 10;
      force_image = round % 2;
      void'(add_headline(0, start, counts, 0, 1'b0, forced));
      force_image = 1 - round % 2;
      void'(add_headline(1, start, counts, 0, 1'b0, forced));
      force_image = -1;
      wait_until(start + 200);
      drain();
    end
    check_idle("after the out-of-range records");
    $display("checked: %0d symbols, %0d depth-2 hits after out-of-range records", symbols_checked,
             d2_hits_checked);
    if (symbols_checked < 1000 || d2_hits_checked < 200) fail("too few depth-2 lookups checked");
    if (errors == 0) begin
      $display("PASS tb_wt_dispeq (out-of-range depth-2 records)");
      $finish;
    end else begin
      $display("FAIL tb_wt_dispeq: %0d errors", errors);
      $fatal(1);
    end
  endtask

  int seed = 1;
  string mode;
  int last_cycle;
  int full_rate_contexts;
  int full_rate_buffers;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "full";
    rng_state = 32'(seed) * 32'h9e37_79b9 + 32'h1234_5678;
    if (rng_state == 0) rng_state = 1;
    make_keywords();
    sym = '0;
    story = '0;
    twr = '0;
    ver = '0;
    ctx_free = '0;
    res_data = '0;
    cycle16 = '0;
    clear_model();
    lane_free_at[0] = 0;
    lane_free_at[1] = 0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    load_images();
    if (mode == "d2_range") d2_range();

    // DR-10: both lanes start headlines in one cycle, keyword ending at window 1 position 15
    begin
      int counts[$];
      int forced[$];
      int start;
      for (int b = 0; b < 6; b++) counts.push_back(8);
      for (int p = 0; p < 48; p++) forced.push_back(-1);
      forced[26] = 9;
      forced[27] = 8;
      forced[28] = 7;
      forced[29] = 6;
      forced[30] = 5;
      forced[31] = 9;
      for (int p = 0; p < 16; p++) forced[p] = 10 + p;  // 16-symbol keyword in window 0
      start = cyc + 10;
      void'(add_headline(0, start, counts, 0, 1'b0, forced));
      void'(add_headline(1, start, counts, 0, 1'b0, forced));
      wait_until(start + 200);
      drain();
    end
    $display("directed DR-10 done, errors %0d", errors);

    // DR-3: bursts of short headlines on both lanes
    last_cycle = add_traffic(cyc + 10, 80, SHAPE_SHORT, 0, 0);
    wait_until(last_cycle);
    drain();
    $display("short-headline burst done, errors %0d", errors);

    // back-to-back 256-symbol headlines on both lanes at the minimum gap
    peak_contexts = 0;
    peak_buffers = 0;
    last_cycle = add_traffic(cyc + 10, 10, SHAPE_DENSE, 256, 0);
    wait_until(last_cycle);
    drain();
    $display("full-rate 256-symbol headlines done, errors %0d", errors);
    full_rate_contexts = peak_contexts;
    full_rate_buffers = peak_buffers;

    // random traffic
    last_cycle = add_traffic(cyc + 10, 150, SHAPE_RANDOM, 0, 20);
    wait_until(last_cycle);
    drain();
    check_idle("after random traffic");
    $display("random traffic done, errors %0d", errors);

    // late hit: window 1 of one headline answers far too late
    $assertoff;
    begin
      int counts[$];
      int forced[$];
      Headline h;
      for (int b = 0; b < 4; b++) counts.push_back(8);
      for (int p = 0; p < 32; p++) forced.push_back((p % 4) + 1);
      h = add_headline_slow(0, cyc + 10, counts, forced);
      wait_until(cyc + 200);
      drain();
    end
    $asserton;
    if (late_expected == 0 || late_events != late_expected || late_counted != late_expected) begin
      fail($sformatf(
           "late hits: expected %0d, events %0d, counted %0d",
           late_expected,
           late_events,
           late_counted
           ));
    end
    check_event_balance("late hits");
    $display("late-hit case done, errors %0d", errors);

    // no context: contexts linger after their last step until the array runs dry
    $assertoff;
    strict = 1'b0;
    linger = 120;
    last_cycle = add_traffic(cyc + 10, 6, SHAPE_DENSE, 256, 0);
    wait_until(last_cycle);
    drain();
    linger = 0;
    repeat (200) @(posedge clk);
    $asserton;
    strict = 1'b1;
    if (lost_windows == 0 || nocontext_events != lost_windows ||
        nocontext_counted != lost_windows) begin
      fail($sformatf(
           "no context: lost %0d, events %0d, counted %0d",
           lost_windows,
           nocontext_events,
           nocontext_counted
           ));
    end
    match_nocontext("no context");
    check_event_balance("no context");
    $display("no-context case done (%0d windows lost), errors %0d", lost_windows, errors);

    // window 0 waits: short headlines hold their contexts long, so the array runs dry and
    // window 0 often gets a context within its wait
    begin
      int lost_before;
      lost_before = lost_windows;
      waited_loads = 0;
      $assertoff;
      strict = 1'b0;
      linger = 400;
      last_cycle = add_traffic(cyc + 10, 150, SHAPE_SHORT, 0, 0);
      wait_until(last_cycle);
      drain();
      linger = 0;
      repeat (600) @(posedge clk);
      $asserton;
      strict = 1'b1;
      if (waited_loads == 0) fail("window 0 never waited for a context");
      match_nocontext("window 0 wait");
      check_event_balance("window 0 wait");
      $display("window 0 wait case done (%0d loads after a wait, %0d windows lost), errors %0d",
               waited_loads, lost_windows - lost_before, errors);
    end

    // NO_CONTEXT burst: contexts are held for good, so every window of full-rate headlines
    // that start together on both lanes is dropped. This is the highest NO_CONTEXT rate the
    // lanes can give; the event queue keeps up with it, so no record is dropped here.
    begin
      int dropped_before;
      int lost_before;
      dropped_before = disp_dropped;
      lost_before = lost_windows;
      $assertoff;
      strict = 1'b0;
      linger = NCYC;
      last_cycle = add_traffic(cyc + 10, 8, SHAPE_DENSE, 256, 0);
      wait_until(last_cycle);
      drain();
      linger = 0;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctx_state[c] == 2) ctx_free_at[c] = cyc + 3;
      end
      repeat (20) @(posedge clk);
      $asserton;
      strict = 1'b1;
      if (lost_windows - lost_before < 150) fail("NO_CONTEXT burst lost too few windows");
      match_nocontext("NO_CONTEXT burst");
      check_event_balance("NO_CONTEXT burst");
      $display("NO_CONTEXT burst done (%0d windows lost, %0d records dropped), errors %0d",
               lost_windows - lost_before, disp_dropped - dropped_before, errors);
    end

    // late-hit burst: every window of full-rate headlines on both lanes answers late, so
    // both lanes log a LATE_HIT in every cycle and the event queue overflows
    begin
      int late_before;
      int events_before;
      int dropped_before;
      late_before = late_expected;
      events_before = late_events;
      dropped_before = eq_dropped;
      $assertoff;
      slow_every = 1'b1;
      last_cycle = add_traffic(cyc + 10, 3, SHAPE_DENSE, 256, 0);
      slow_every = 1'b0;
      wait_until(last_cycle);
      drain();
      $asserton;
      if (eq_dropped == dropped_before) fail("late-hit burst dropped no event");
      if (late_events - events_before + eq_dropped - dropped_before !=
          late_expected - late_before) begin
        fail($sformatf("late-hit burst: %0d late releases, %0d events, %0d dropped",
                       late_expected - late_before, late_events - events_before,
                       eq_dropped - dropped_before));
      end
      check_event_balance("late-hit burst");
      $display("late-hit burst done (%0d late releases, %0d records dropped), errors %0d",
               late_expected - late_before, eq_dropped - dropped_before, errors);
    end

    // reset in mid-traffic, then an access in the first cycle after reset
    last_cycle = add_traffic(cyc + 10, 20, SHAPE_RANDOM, 0, 5);
    wait_until(cyc + 60);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #0.5;

    // A table write and a story record arrive in the first cycle after reset. Its headline
    // uses the active image, which is empty after reset, while the write fills the shadow.
    lane_free_at[0] = cyc - 4;
    lane_free_at[1] = cyc + 20;
    force_image = int'(ver.image);
    begin
      int counts[$];
      int forced[$];
      counts.push_back(8);
      counts.push_back(8);
      counts.push_back(3);
      void'(add_headline(0, cyc + 4, counts, 0, 1'b0, forced));
    end
    force_image = -1;
    queue_d2_image();
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (ctx_load[0].valid || ctx_load[1].valid || beat_map[0].valid || beat_map[1].valid ||
        release_beat[0].valid || release_beat[1].valid || rbuf_free != '0) begin
      fail("outputs active in the first cycles after reset");
    end
    while (twr_queue.size() > 0) @(posedge clk);
    repeat (80) @(posedge clk);
    drain();
    load_images();
    last_cycle = add_traffic(cyc + 4, 60, SHAPE_RANDOM, 0, 10);
    wait_until(last_cycle);
    drain();
    check_idle("after reset traffic");
    check_event_balance("after reset traffic");
    $display("reset case done, errors %0d", errors);

    // reset again, then full-rate headlines on both lanes whose story records arrive in the
    // first cycle after it, so loads start as early as the lanes allow
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #0.5;
    force_image = int'(ver.image);
    begin
      int counts[$];
      int forced[$];
      for (int b = 0; b < 32; b++) counts.push_back(8);
      void'(add_headline(0, cyc + 4, counts, 0, 1'b0, forced));
      void'(add_headline(1, cyc + 4, counts, 0, 1'b0, forced));
    end
    last_cycle = add_traffic(cyc + 4, 3, SHAPE_DENSE, 256, 0);
    force_image = -1;
    rst_n = 1'b1;
    wait_until(last_cycle);
    drain();
    check_idle("after the second reset");
    check_event_balance("after the second reset");
    $display("early traffic after reset done, errors %0d", errors);

    $display("measured: warm-window write %0d cycles after arrival, window 0 %0d",
             max_warm_latency, max_cold_latency);
    $display("measured: peak contexts %0d, result buffers %0d at full rate; %0d, %0d overall",
             full_rate_contexts, full_rate_buffers, peak_contexts, peak_buffers);
    $display("checked: %0d symbols, %0d depth-2 hits, %0d beat map entries, %0d releases",
             symbols_checked, d2_hits_checked, maps_checked, releases_checked);
    $display("checked: %0d end marks, %0d early buffer frees, %0d late hits, %0d lost windows",
             dummies, early_frees, late_expected, lost_windows);
    $display("checked: %0d cycles of image busy", busy_checked);
    $display("checked: %0d NO_CONTEXT records, %0d and %0d records dropped by wt_disp and wt_eq",
             records_checked, disp_dropped_all, eq_dropped_all);
    if (releases_checked == 0 || symbols_checked == 0 || busy_checked == 0 || dummies == 0 ||
        early_frees == 0 || records_checked == 0) begin
      fail("a check never ran");
    end
    if (errors == 0) begin
      $display("PASS tb_wt_dispeq");
      $finish;
    end else begin
      $display("FAIL tb_wt_dispeq: %0d errors", errors);
      $fatal(1);
    end
  end

  function automatic Headline add_headline_slow(int lane, int first_group, int counts[$],
                                                int forced[$]);
    /*verilator no_inline_task*/
    Headline h;
    // window 1 of the next headline built is slow; the flag is read in new_win
    slow_next = 1'b1;
    h = add_headline_flagged(lane, first_group, counts, forced);
    slow_next = 1'b0;
    return h;
  endfunction

  function automatic Headline add_headline_flagged(int lane, int first_group, int counts[$],
                                                   int forced[$]);
    /*verilator no_inline_task*/
    return add_headline(lane, first_group, counts, 0, 1'b0, forced);
  endfunction

endmodule
