// Unit testbench of wt_arb, rx beat records checked against a sequence-state model.
module tb_wt_arb;
  import wt_pkg::*;

  localparam int LANES = 2;
  localparam int FEEDS = 4;
  localparam int WINDOW = 64;
  localparam int PAST = 48;
  localparam int SLOTS = 16;
  localparam int EVENT_LAG = 16;  // cycles from a cause to its event record, at most
  localparam int COUNT_LAG = 6;  // cycles from a cause to its counter increment, at most
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  typedef longint unsigned u64;

  typedef enum int {
    M_MISSING,
    M_ACTIVE,
    M_RECEIVED,
    M_CLOSED
  } mstate_e;

  typedef enum int {
    P_FREE,
    P_ACTIVE,
    P_GOOD,
    P_CLOSED
  } pstate_e;

  typedef struct {
    pstate_e   state;
    u64        seq;
    wt_story_t story;
  } mprov_t;

  typedef struct {
    bit        outstanding;
    bit        bad;
    wt_story_t story;
    int        feed;
    u64        seq;
    bit        prov;
    int        line;
  } mslot_t;

  typedef struct {
    string  key;
    longint at;
  } mevent_t;

  typedef struct {
    int     counter;
    longint at;
  } mcount_t;

  typedef struct {
    longint    at;
    int        lane;
    int        feed;
    u64        seq;
    wt_story_t story;
  } won_t;

  typedef struct {
    int feed;
    u64 seq;
    int category;
    u64 story_id;
    int hl_length;
    int pre;        // beats before the header beat
    bit hl_in_hdr;  // headline starts in the header beat
    int body;       // beats after the headline's last beat
    bit fcs_bad;
    int trunc_at;   // headline beat that ends the frame early, -1 none, -2 the header beat
    u64 tod;
  } frame_t;

  // DUT
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  wt_rx_beat_t   [      LANES-1:0]      rx_beat;
  wt_stamp_t                            cycle;
  wt_ver_t                              ver;
  wt_story_rec_t [      LANES-1:0]      story;
  wt_lane_beat_t [      LANES-1:0]      lane_beat;
  wt_verdict_t   [      LANES-1:0]      verdict;
  wt_decide_t    [      LANES-1:0]      decide;
  wt_event_req_t                        event_out;
  logic          [WT_COUNTERS-1:0][1:0] count;

  wt_arb dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_beat(rx_beat),
      .cycle(cycle),
      .ver(ver),
      .story(story),
      .lane_beat(lane_beat),
      .verdict(verdict),
      .decide(decide),
      .event_out(event_out),
      .count(count)
  );

  always #1 clk = ~clk;

  // RANDOM NUMBERS
  u64 rng_state = 64'h9e37_79b9_7f4a_7c15;

  // Often-called functions and tasks stay out of line to keep the generated C++ small. They use
  // the testbench's own variables, which the simulator reports as impure for such a routine.
  /*verilator lint_off IMPURE*/
  function automatic u64 rnd64();
    /*verilator no_inline_task*/
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rnd(int n);
    /*verilator no_inline_task*/
    return int'(rnd64() % u64'(n));
  endfunction

  // RESULTS
  int errors = 0;
  string first_error = "";

  function automatic void fail(string text);
    /*verilator no_inline_task*/
    if (errors == 0) begin
      first_error = text;
    end
    errors++;
    if (errors <= 20) begin
      $display("ERROR @%0t: %s", $time, text);
    end
  endfunction

  // MODEL
  bit m_init[FEEDS];
  bit m_start[FEEDS];  // first header of the feed was in the last cycle
  u64 m_base[FEEDS];
  u64 m_next[FEEDS];
  int m_st[FEEDS][u64];
  mprov_t m_prov[FEEDS][LANES];
  mslot_t m_slot[SLOTS];
  wt_story_t m_story_next;
  bit m_lane_win[LANES];
  wt_story_t m_lane_story[LANES];
  bit m_lane_start[LANES];
  bit m_lane_done[LANES];
  wt_verdict_t m_verdict_q[LANES];
  int m_frame_feed[LANES];  // story open on each lane
  u64 m_frame_seq[LANES];
  u64 m_frame_sid[LANES];
  bit m_frame_prov[LANES];
  wt_decide_t m_decide_q[LANES];
  bit m_adv_valid;
  int m_adv_entry;
  bit m_adv_quiet;
  wt_story_rec_t exp_story[LANES];
  wt_lane_beat_t exp_lane[LANES];
  wt_verdict_t exp_verdict[LANES];
  mevent_t exp_events[$];
  mcount_t exp_counts[$];
  string got_events[$];
  int got_count[WT_COUNTERS];
  won_t wins[$];
  string all_events[$];  // events of the current phase, for directed checks
  wt_event_t all_records[$];  // whole records of the current phase

  // Model paths taken, printed at the end so a run that misses a case shows it
  typedef enum int {
    C_FRESH,
    C_SHARED_START,
    C_HELD_START,
    C_WINDOW,
    C_PROVISIONAL,
    C_DUPLICATE,
    C_TIE,
    C_DUP_NEXT_CYCLE,
    C_DUP_TWO_CYCLES,
    C_STALE,
    C_NO_SLOT,
    C_GAP_HEADER,
    C_PLACE_INSIDE,
    C_PLACE_MOVE,
    C_PLACE_BELOW,
    C_PLACE_WAIT,
    C_SCRUB,
    C_REVERT,
    C_CLOSE,
    C_PROV_REVERT,
    C_PROV_CLOSE,
    C_SLIDE,
    C_TRUNC,
    C_COVERS
  } cover_e;
  int covered      [C_COVERS];
  u64 last_won_seq [       2] [LANES];  // winners one and two cycles back
  int last_won_feed[       2] [LANES];
  bit last_won     [       2] [LANES];

  function automatic bit won_recently(int back, int feed, u64 seq);
    for (int l = 0; l < LANES; l++) begin
      if (last_won[back][l] && last_won_feed[back][l] == feed && last_won_seq[back][l] == seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_reset();
    m_story_next = '0;
    m_adv_valid  = 1'b0;
    m_adv_entry  = 0;
    m_adv_quiet  = 1'b0;
    for (int g = 0; g < FEEDS; g++) begin
      m_init[g]  = 1'b0;
      m_start[g] = 1'b0;
      m_base[g]  = 0;
      m_next[g]  = 0;
      m_st[g].delete();
      for (int l = 0; l < LANES; l++) begin
        m_prov[g][l] = '{state: P_FREE, seq: 0, story: '0};
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      m_slot[k] = '{outstanding: 0, bad: 0, story: '0, feed: 0, seq: 0, prov: 0, line: 0};
    end
    for (int l = 0; l < LANES; l++) begin
      m_lane_win[l] = 1'b0;
      m_lane_story[l] = '0;
      m_lane_start[l] = 1'b0;
      m_lane_done[l] = 1'b0;
      m_verdict_q[l] = '0;
      m_frame_feed[l] = 0;
      m_frame_seq[l] = 0;
      m_frame_sid[l] = 0;
      m_frame_prov[l] = 0;
      m_decide_q[l] = '0;
      exp_story[l] = '0;
      exp_lane[l] = '0;
      exp_verdict[l] = '0;
    end
  endfunction

  function automatic bit m_in(int feed, u64 seq);
    return seq >= m_base[feed] && seq - m_base[feed] < u64'(WINDOW);
  endfunction

  function automatic bit m_above(int feed, u64 seq);
    return seq >= m_base[feed] && seq - m_base[feed] >= u64'(WINDOW);
  endfunction

  function automatic int m_state(int feed, u64 seq);
    return m_st[feed].exists(seq) ? m_st[feed][seq] : M_MISSING;
  endfunction

  function automatic bit m_prov_hit(int feed, u64 seq);
    for (int l = 0; l < LANES; l++) begin
      if (m_prov[feed][l].state != P_FREE && m_prov[feed][l].seq == seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit m_taken(int feed, u64 seq);
    return m_prov_hit(feed, seq) || (m_in(feed, seq) && m_state(feed, seq) != M_MISSING);
  endfunction

  function automatic bit m_prov_open(int feed, int line);
    return m_prov[feed][line].state == P_FREE || m_prov[feed][line].state == P_CLOSED;
  endfunction

  function automatic string event_key(wt_event_e kind, int lane, int feed, wt_story_t story_number,
                                      u64 seq, u64 run, wt_stamp_t at);
    return $sformatf(
        "%s lane=%0d feed=%0d story=%0d seq=%0d count=%0d cycle=%0d",
        kind.name(),
        lane,
        feed,
        story_number,
        seq,
        run,
        at
    );
  endfunction

  function automatic void expect_event(wt_event_e kind, int lane, int feed, wt_story_t story_number,
                                       u64 seq, u64 run, wt_stamp_t at, longint now);
    exp_events.push_back('{key: event_key(kind, lane, feed, story_number, seq, run, at), at: now
                         });
  endfunction

  function automatic void expect_count(wt_counter_e counter, longint now);
    exp_counts.push_back('{counter: int'(counter), at: now});
  endfunction

  // Header decisions against the state at the start of the cycle, then every update of the cycle
  function automatic void model_step(wt_rx_beat_t [LANES-1:0] b, wt_decide_t [LANES-1:0] d,
                                     wt_stamp_t at, wt_ver_t v, longint now);
    bit        hv       [LANES];
    int        f        [LANES];
    u64        s        [LANES];
    bit        win      [LANES];
    bit        dup      [LANES];
    bit        fresh    [LANES];
    bit        wwin     [LANES];
    bit        pwin     [LANES];
    wt_story_t number   [LANES];
    bit        quiet    [FEEDS];
    bit        v_recv   [LANES];
    bit        v_good   [LANES];
    mslot_t    vs       [LANES];
    bit        d_match  [LANES];
    bit        d_window [LANES];
    bit        d_prov   [LANES];
    mslot_t    ds       [LANES];
    bit        a_apply;
    int        a_feed;
    int        a_line;
    u64        a_seq;
    bit        a_in;
    bit        a_above;
    bit        any_good;
    int        pick;
    bit        scrub    [FEEDS] [LANES];

    // headers
    for (int l = 0; l < LANES; l++) begin
      hv[l] = b[l].hdr;
      f[l] = int'(b[l].fields.feed);
      s[l] = b[l].fields.seq;
      win[l] = 0;
      dup[l] = 0;
      fresh[l] = 0;
      wwin[l] = 0;
      pwin[l] = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      if (!hv[l]) begin
        continue;
      end
      if (l == 1 && hv[0] && f[0] == f[1] && s[0] == s[1] && win[0]) begin
        dup[l] = 1;
        covered[C_TIE]++;
      end else if (!m_init[f[l]]) begin
        if (l == 1 && hv[0] && f[0] == f[1]) begin
          pwin[l] = m_prov_open(f[l], l);
          covered[C_SHARED_START]++;
        end else begin
          fresh[l] = 1;
          covered[C_FRESH]++;
        end
      end else if (m_start[f[l]]) begin
        // held provisionally in the cycle after the feed's first header
        if (s[l] == m_base[f[l]]) begin
          dup[l] = 1;
        end else begin
          pwin[l] = m_prov_open(f[l], l);
          covered[C_HELD_START]++;
        end
      end else if (m_taken(f[l], s[l])) begin
        dup[l] = 1;
      end else if (m_in(f[l], s[l])) begin
        wwin[l] = 1;
      end else if (m_above(f[l], s[l]) && m_prov_open(f[l], l)) begin
        pwin[l] = 1;
      end else if (m_above(f[l], s[l])) begin
        covered[C_NO_SLOT]++;
      end
      win[l] = fresh[l] || wwin[l] || pwin[l];
      covered[C_WINDOW] += int'(wwin[l]);
      covered[C_PROVISIONAL] += int'(pwin[l]);
      covered[C_DUPLICATE] += int'(dup[l]);
      covered[C_STALE] += int'(!win[l] && !dup[l]);
      if (dup[l] && won_recently(0, f[l], s[l])) begin
        covered[C_DUP_NEXT_CYCLE]++;
      end
      if (dup[l] && won_recently(1, f[l], s[l])) begin
        covered[C_DUP_TWO_CYCLES]++;
      end
    end
    number[0] = m_story_next;
    number[1] = m_story_next + wt_story_t'(win[0]);
    for (int l = 0; l < LANES; l++) begin
      last_won[1][l] = last_won[0][l];
      last_won_feed[1][l] = last_won_feed[0][l];
      last_won_seq[1][l] = last_won_seq[0][l];
      last_won[0][l] = win[l];
      last_won_feed[0][l] = f[l];
      last_won_seq[0][l] = s[l];
    end
    for (int g = 0; g < FEEDS; g++) begin
      quiet[g] = !((hv[0] && f[0] == g) || (hv[1] && f[1] == g));
    end

    // verdicts given last cycle, each for the story open on its lane
    for (int l = 0; l < LANES; l++) begin
      vs[l] = '{
          outstanding: 1,
          bad: m_verdict_q[l].fcs_bad,
          story: m_verdict_q[l].story,
          feed: m_frame_feed[l],
          seq: m_frame_seq[l],
          prov: m_frame_prov[l],
          line: l
      };
      v_recv[l] = m_verdict_q[l].valid && !m_verdict_q[l].fcs_bad && !vs[l].prov &&
          m_in(vs[l].feed, vs[l].seq);
      v_good[l] = m_verdict_q[l].valid && !m_verdict_q[l].fcs_bad && vs[l].prov &&
          m_prov[vs[l].feed][vs[l].line].state == P_ACTIVE &&
          m_prov[vs[l].feed][vs[l].line].seq == vs[l].seq;
    end

    // answers taken last cycle
    for (int l = 0; l < LANES; l++) begin
      ds[l] = m_slot[int'(m_decide_q[l].story)%SLOTS];
      d_match[l] = m_decide_q[l].valid && ds[l].outstanding && ds[l].story == m_decide_q[l].story;
      d_window[l] = d_match[l] && ds[l].bad && !ds[l].prov && m_in(ds[l].feed, ds[l].seq);
      d_prov[l] = d_match[l] && ds[l].bad && ds[l].prov &&
          m_prov[ds[l].feed][ds[l].line].state == P_ACTIVE &&
          m_prov[ds[l].feed][ds[l].line].seq == ds[l].seq;
    end

    // provisional placement, one entry examined in one cycle and placed in the next quiet one
    a_apply = m_adv_valid && m_adv_quiet && quiet[m_adv_entry/LANES];
    a_feed = m_adv_entry / LANES;
    a_line = m_adv_entry % LANES;
    a_seq = m_prov[a_feed][a_line].seq;
    a_in = a_apply && m_in(a_feed, a_seq);
    a_above = a_apply && m_above(a_feed, a_seq);
    any_good = 0;
    pick = 0;
    for (int p = FEEDS * LANES - 1; p >= 0; p--) begin
      if (m_prov[p/LANES][p%LANES].state == P_GOOD) begin
        any_good = 1;
        pick = p;
      end
    end

    for (int g = 0; g < FEEDS; g++) begin
      for (int l = 0; l < LANES; l++) begin
        scrub[g][l] = m_prov[g][l].state == P_CLOSED && m_in(g, m_prov[g][l].seq);
      end
    end

    // window updates
    for (int l = 0; l < LANES; l++) begin
      if (v_recv[l]) begin
        m_st[vs[l].feed][vs[l].seq] = M_RECEIVED;
      end
      if (d_window[l]) begin
        m_st[ds[l].feed][ds[l].seq] = m_decide_q[l].close ? M_CLOSED : M_MISSING;
      end
      covered[C_CLOSE] += int'(d_match[l] && ds[l].bad && !ds[l].prov && m_decide_q[l].close);
      covered[C_PROV_REVERT] += int'(d_prov[l] && !m_decide_q[l].close);
      covered[C_PROV_CLOSE] += int'(d_prov[l] && m_decide_q[l].close);
      if (d_match[l] && ds[l].bad && !ds[l].prov && !m_decide_q[l].close) begin
        covered[C_REVERT]++;
        expect_event(WT_EV_REVERT, ds[l].line, ds[l].feed, ds[l].story, ds[l].seq, 1, at, now);
        expect_count(WT_CNT_REVERT, now);
      end
    end
    for (int g = 0; g < FEEDS; g++) begin
      for (int l = 0; l < LANES; l++) begin
        if (scrub[g][l]) begin
          covered[C_SCRUB]++;
          m_st[g][m_prov[g][l].seq] = M_CLOSED;
        end
      end
    end
    covered[C_PLACE_WAIT] += int'(m_adv_valid && !a_apply);
    covered[C_PLACE_BELOW] += int'(a_apply && !a_in && !a_above);
    if (a_in) begin
      covered[C_PLACE_INSIDE]++;
      m_st[a_feed][a_seq] = M_RECEIVED;
      if (a_seq >= m_next[a_feed]) begin
        if (a_seq > m_next[a_feed]) begin
          expect_event(WT_EV_GAP, a_line, a_feed, m_prov[a_feed][a_line].story, m_next[a_feed],
                       a_seq - m_next[a_feed], at, now);
          expect_count(WT_CNT_GAP, now);
        end
        m_next[a_feed] = a_seq + 1;
        if (m_next[a_feed] - m_base[a_feed] > u64'(PAST)) begin
          m_base[a_feed] = m_next[a_feed] - u64'(PAST);
        end
      end
    end
    if (a_above) begin
      covered[C_PLACE_MOVE]++;
      expect_event(WT_EV_GAP, a_line, a_feed, m_prov[a_feed][a_line].story, m_next[a_feed],
                   a_seq - m_next[a_feed], at, now);
      expect_count(WT_CNT_GAP, now);
      m_base[a_feed] = a_seq + 1 - u64'(PAST);
      m_next[a_feed] = a_seq + 1;
      m_st[a_feed][a_seq] = M_RECEIVED;
    end

    for (int g = 0; g < FEEDS; g++) begin
      m_start[g] = (fresh[0] && f[0] == g) || (fresh[1] && f[1] == g);
    end
    for (int l = 0; l < LANES; l++) begin
      if (fresh[l]) begin
        m_init[f[l]] = 1;
        m_base[f[l]] = s[l];
        m_next[f[l]] = s[l] + 1;
        m_st[f[l]].delete();
        m_st[f[l]][s[l]] = M_ACTIVE;
      end
    end
    for (int g = 0; g < FEEDS; g++) begin
      int ahead[$];
      for (int l = 0; l < LANES; l++) begin
        if (wwin[l] && f[l] == g) begin
          m_st[g][s[l]] = M_ACTIVE;
          if (s[l] >= m_next[g]) begin
            ahead.push_back(l);
          end
        end
      end
      if (ahead.size() == 2 && s[ahead[1]] < s[ahead[0]]) begin
        ahead.reverse();
      end
      foreach (ahead[k]) begin
        int l;
        l = ahead[k];
        if (s[l] > m_next[g]) begin
          covered[C_GAP_HEADER]++;
          expect_event(WT_EV_GAP, l, g, number[l], m_next[g], s[l] - m_next[g], at, now);
          expect_count(WT_CNT_GAP, now);
        end
        m_next[g] = s[l] + 1;
      end
      if (m_init[g] && m_next[g] - m_base[g] > u64'(PAST)) begin
        covered[C_SLIDE]++;
        m_base[g] = m_next[g] - u64'(PAST);
      end
    end

    // provisional entries, later lines take priority
    for (int g = 0; g < FEEDS; g++) begin
      for (int l = 0; l < LANES; l++) begin
        if (scrub[g][l]) begin
          m_prov[g][l].state = P_FREE;
        end
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (d_prov[l]) begin
        m_prov[ds[l].feed][ds[l].line].state = m_decide_q[l].close ? P_CLOSED : P_FREE;
      end
      if (v_good[l]) begin
        m_prov[vs[l].feed][vs[l].line].state = P_GOOD;
      end
    end
    if (a_apply) begin
      m_prov[a_feed][a_line].state = P_FREE;
    end
    for (int l = 0; l < LANES; l++) begin
      if (pwin[l]) begin
        m_prov[f[l]][l] = '{state: P_ACTIVE, seq: s[l], story: number[l]};
      end
    end
    if (a_apply) begin
      m_adv_valid = 0;
    end else begin
      m_adv_valid = any_good;
      m_adv_entry = pick;
      m_adv_quiet = quiet[pick/LANES];
    end

    // story slots, written at the verdict
    for (int l = 0; l < LANES; l++) begin
      if (d_match[l]) begin
        m_slot[int'(m_decide_q[l].story)%SLOTS].outstanding = 0;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (m_verdict_q[l].valid) begin
        m_slot[int'(m_verdict_q[l].story)%SLOTS] = vs[l];
      end
      if (hv[l]) begin
        m_frame_feed[l] = f[l];
        m_frame_seq[l]  = s[l];
        m_frame_sid[l]  = b[l].fields.story_id;
        m_frame_prov[l] = pwin[l];
      end
    end
    m_story_next = m_story_next + wt_story_t'(win[0]) + wt_story_t'(win[1]);

    // lanes
    for (int l = 0; l < LANES; l++) begin
      bit        carry;
      wt_story_t current;
      bit        cut;
      bit        ends;
      bit        headline;

      if (win[l]) begin
        expect_count(WT_CNT_STORIES, now);
      end
      if (dup[l]) begin
        expect_count(WT_CNT_DUPLICATE, now);
      end
      if (hv[l] && !win[l] && !dup[l]) begin
        expect_count(WT_CNT_STALE, now);
      end

      carry = hv[l] ? win[l] : m_lane_win[l];
      current = hv[l] ? number[l] : m_lane_story[l];
      cut = b[l].eof && b[l].trunc;
      ends = b[l].hl_end || cut;
      headline = carry && (hv[l] || !m_lane_done[l]) && (b[l].hl || cut);

      exp_story[l] = '0;
      if (win[l]) begin
        exp_story[l].valid = 1'b1;
        exp_story[l].lane = 1'(l);
        exp_story[l].story = number[l];
        exp_story[l].feed = b[l].fields.feed;
        exp_story[l].category = b[l].fields.category;
        exp_story[l].seq = b[l].fields.seq;
        exp_story[l].story_id = b[l].fields.story_id;
        exp_story[l].hl_length = b[l].fields.hl_length;
        exp_story[l].ver = v;
        exp_story[l].tod_frame = b[l].tod_frame;
      end

      exp_lane[l] = '0;
      if (headline) begin
        exp_lane[l].valid = 1'b1;
        exp_lane[l].start = hv[l] || !m_lane_start[l];
        exp_lane[l].last  = ends;
        exp_lane[l].trunc = cut;
        exp_lane[l].story = current;
        exp_lane[l].data  = b[l].data;
        exp_lane[l].keep  = b[l].hl ? b[l].keep : 8'h00;
        exp_lane[l].stamp = b[l].stamp;
      end

      exp_verdict[l] = '0;
      if (b[l].eof && carry) begin
        exp_verdict[l].valid = 1'b1;
        exp_verdict[l].lane = 1'(l);
        exp_verdict[l].story = current;
        exp_verdict[l].fcs_bad = b[l].fcs_bad;
        exp_verdict[l].trunc = cut;
        if (cut) begin
          covered[C_TRUNC]++;
          expect_count(WT_CNT_TRUNC, now);
          expect_event(WT_EV_TRUNC, l, m_frame_feed[l], current, m_frame_seq[l], m_frame_sid[l],
                       b[l].stamp, now);
        end
      end

      if (hv[l]) begin
        m_lane_win[l]   = win[l];
        m_lane_story[l] = number[l];
        m_lane_start[l] = headline;
        m_lane_done[l]  = headline && ends;
      end else if (headline) begin
        m_lane_start[l] = 1'b1;
        m_lane_done[l]  = ends;
      end
      if (b[l].eof) begin
        m_lane_win[l] = 1'b0;
      end
      m_verdict_q[l] = exp_verdict[l];
      m_decide_q[l]  = d[l];
    end
  endfunction

  // STIMULUS SCHEDULE
  wt_rx_beat_t sched[LANES][longint];
  int sched_frame[LANES][longint];
  wt_decide_t decide_at[LANES][longint];
  int frames = 0;
  longint tb_cycle = 0;
  bit reset_request = 1'b1;
  int close_mode = 0;  // 0 random, 1 always return to missing, 2 always close
  int decide_delay_max = 3;
  longint hold_until[int];  // answers held back for chosen story numbers
  bit hold_close[int];

  function automatic frame_t frame(int feed, u64 seq);
    /*verilator no_inline_task*/
    frame_t fr;
    fr.feed = feed;
    fr.seq = seq;
    fr.category = rnd(64);
    fr.story_id = rnd64();
    fr.hl_length = 1 + rnd(24);
    fr.pre = 1 + rnd(2);
    fr.hl_in_hdr = rnd(2) == 1;
    fr.body = rnd(3);
    fr.fcs_bad = 1'b0;
    fr.trunc_at = -1;
    fr.tod = rnd64();
    return fr;
  endfunction

  function automatic void build(frame_t fr, ref wt_rx_beat_t q[$]);
    /*verilator no_inline_task*/
    wt_msg_hdr_t fields;
    wt_rx_beat_t beat;
    int          left;
    int          hl_beats;
    fields = '0;
    fields.version = 8'(WT_MSG_VERSION);
    fields.feed = wt_feed_t'(fr.feed);
    fields.category = WT_CAT_W'(fr.category);
    fields.seq = fr.seq;
    fields.story_id = fr.story_id;
    fields.hl_offset = 16'(WT_MSG_HDR_BYTES);
    fields.hl_length = WT_HL_LEN_W'(fr.hl_length);
    q.delete();
    for (int k = 0; k < fr.pre; k++) begin
      beat = '0;
      beat.data = rnd64();
      q.push_back(beat);
    end
    beat = '0;
    beat.hdr = 1'b1;
    beat.fields = fields;
    beat.tod_frame = fr.tod;
    beat.data = rnd64();
    left = fr.hl_length;
    if (fr.hl_in_hdr && fr.trunc_at != -2) begin
      int n;
      n = (left < 4) ? left : 4;
      beat.hl = 1'b1;
      beat.keep = 8'(((1 << n) - 1) << 4);
      left -= n;
      beat.hl_end = left == 0;
    end
    q.push_back(beat);
    hl_beats = 0;
    while (left > 0) begin
      int n;
      n = (left < 8) ? left : 8;
      beat = '0;
      beat.fields = fields;
      beat.tod_frame = fr.tod;
      beat.data = rnd64();
      beat.hl = 1'b1;
      beat.keep = 8'((1 << n) - 1);
      left -= n;
      beat.hl_end = left == 0;
      q.push_back(beat);
      hl_beats++;
    end
    for (int k = 0; k < fr.body; k++) begin
      beat = '0;
      beat.fields = fields;
      beat.tod_frame = fr.tod;
      beat.data = rnd64();
      q.push_back(beat);
    end
    if (fr.trunc_at == -2) begin
      while (q.size() > fr.pre + 1) begin
        void'(q.pop_back());
      end
      q[fr.pre].trunc = 1'b1;
    end else if (fr.trunc_at >= 0 && fr.trunc_at < hl_beats) begin
      // the frame stops inside the headline
      while (q.size() > fr.pre + 2 + fr.trunc_at) begin
        void'(q.pop_back());
      end
      q[q.size()-1].hl_end = 1'b0;
      q[q.size()-1].trunc  = 1'b1;
    end
    q[q.size()-1].eof = 1'b1;
    q[q.size()-1].fcs_bad = fr.fcs_bad;
  endfunction

  // Frame on one line from cycle at, returns the cycle of its header beat
  function automatic longint put(int lane, longint at, frame_t fr);
    /*verilator no_inline_task*/
    wt_rx_beat_t q[$];
    build(fr, q);
    frames++;
    foreach (q[k]) begin
      if (sched[lane].exists(at + k)) begin
        fail($sformatf("testbench: frames overlap on line %0d at cycle %0d", lane, at + k));
      end
      sched[lane][at+k] = q[k];
      sched_frame[lane][at+k] = frames;
    end
    return at + fr.pre;
  endfunction

  function automatic longint frame_beats(frame_t fr);
    /*verilator no_inline_task*/
    wt_rx_beat_t q[$];
    u64 saved;
    saved = rng_state;
    build(fr, q);
    rng_state = saved;
    return q.size();
  endfunction

  // RECONCILE
  // Events and counts of one phase, allowing for causes too recent to have reached the outputs
  function automatic void reconcile(longint now, string phase);
    /*verilator no_inline_task*/
    string pending[$];
    int    totals[WT_COUNTERS];
    int    recent[WT_COUNTERS];
    foreach (got_events[k]) begin
      pending.push_back(got_events[k]);
    end
    foreach (exp_events[k]) begin
      int found[$];
      found = pending.find_first_index(x) with (x == exp_events[k].key);
      if (found.size() > 0) begin
        pending.delete(found[0]);
      end else if (exp_events[k].at < now - EVENT_LAG) begin
        fail($sformatf("%s: expected event missing: %s", phase, exp_events[k].key));
      end
    end
    foreach (pending[k]) begin
      fail($sformatf("%s: unexpected event: %s", phase, pending[k]));
    end
    for (int c = 0; c < WT_COUNTERS; c++) begin
      totals[c] = 0;
      recent[c] = 0;
    end
    foreach (exp_counts[k]) begin
      totals[exp_counts[k].counter]++;
      if (exp_counts[k].at >= now - COUNT_LAG) begin
        recent[exp_counts[k].counter]++;
      end
    end
    for (int c = 0; c < WT_COUNTERS; c++) begin
      if (got_count[c] > totals[c] || got_count[c] < totals[c] - recent[c]) begin
        fail($sformatf(
             "%s: counter %0d is %0d, model %0d (%0d recent)",
             phase,
             c,
             got_count[c],
             totals[c],
             recent[c]
             ));
      end
      got_count[c] = 0;
    end
    exp_events.delete();
    exp_counts.delete();
    got_events.delete();
  endfunction

  // CYCLE
  // At each falling edge: check the outputs of the last rising edge, answer verdicts, drive the
  // next inputs and step the model with them.
  always @(negedge clk) begin
    bit                      was_reset;
    bit                      next_rst_n;
    wt_rx_beat_t [LANES-1:0] beats;
    wt_decide_t  [LANES-1:0] answers;
    wt_ver_t                 versions;

    was_reset = !rst_n;
    if (!was_reset) begin
      for (int l = 0; l < LANES; l++) begin
        // fields of an invalid record are not compared
        if ((story[l].valid !== 1'b0 || exp_story[l].valid) && story[l] !== exp_story[l]) begin
          fail(
              $sformatf(
              "cycle %0d lane %0d story record %p, expected %p", tb_cycle, l, story[l], exp_story[l]
              ));
        end
        if ((lane_beat[l].valid !== 1'b0 || exp_lane[l].valid) && lane_beat[l] !== exp_lane[l])
        begin
          fail(
              $sformatf(
              "cycle %0d lane %0d lane beat %p, expected %p", tb_cycle, l, lane_beat[l], exp_lane[l]
              ));
        end
        if ((verdict[l].valid !== 1'b0 || exp_verdict[l].valid) && verdict[l] !== exp_verdict[l])
        begin
          fail($sformatf(
               "cycle %0d lane %0d verdict %p, expected %p", tb_cycle, l, verdict[l], exp_verdict[l]
               ));
        end
        if (story[l].valid) begin
          wins.push_back('{at: tb_cycle, lane: l, feed: int'(story[l].feed), seq: story[l].seq,
                         story: story[l].story});
        end
        if (verdict[l].valid) begin
          longint when;
          wt_decide_t answer;
          answer = '0;
          answer.valid = 1'b1;
          answer.story = verdict[l].story;
          if (close_mode == 1) begin
            answer.close = 1'b0;
          end else if (close_mode == 2) begin
            answer.close = 1'b1;
          end else begin
            answer.close = rnd(2) == 1;
          end
          // wt_ord answers every verdict here, a good one included
          when = tb_cycle + 1 + rnd(decide_delay_max + 1);
          if (hold_until.exists(int'(verdict[l].story))) begin
            when = hold_until[int'(verdict[l].story)];
            answer.close = hold_close[int'(verdict[l].story)];
            hold_until.delete(int'(verdict[l].story));
          end
          while (decide_at[l].exists(
              when
          )) begin
            when++;
          end
          decide_at[l][when] = answer;
        end
      end
      if (event_out.valid !== 1'b0) begin
        string key;
        key = event_key(
          event_out.event_rec.kind,
          int'(event_out.event_rec.lane),
          int'(event_out.event_rec.feed),
          event_out.event_rec.story,
          event_out.event_rec.seq,
          event_out.event_rec.story_id,
          event_out.event_rec.cycle
        );
        got_events.push_back(key);
        all_events.push_back(key);
        all_records.push_back(event_out.event_rec);
      end
      for (int c = 0; c < WT_COUNTERS; c++) begin
        got_count[c] += int'(count[c]);
      end
    end else begin
      if (story !== '0 || lane_beat !== '0 || verdict !== '0 || event_out !== '0 ||
          count !== '0) begin
        fail($sformatf("cycle %0d outputs not idle in reset", tb_cycle));
      end
    end

    tb_cycle++;
    next_rst_n = !reset_request;

    if (!next_rst_n && rst_n) begin
      // line reset: the rest of every open frame is lost, as wt_rx discards through tlast
      reconcile(tb_cycle, $sformatf("reset at cycle %0d", tb_cycle));
      for (int l = 0; l < LANES; l++) begin
        if (sched[l].exists(tb_cycle) || sched[l].exists(tb_cycle - 1)) begin
          int     open_frame;
          longint k;
          open_frame = sched_frame[l].exists(tb_cycle) ? sched_frame[l][tb_cycle] : -1;
          k = tb_cycle;
          while (sched[l].exists(
              k
          ) && sched_frame[l][k] == open_frame) begin
            sched[l].delete(k);
            sched_frame[l].delete(k);
            k++;
          end
        end
        decide_at[l].delete();
      end
    end

    versions = wt_ver_t'(rnd(16));
    for (int l = 0; l < LANES; l++) begin
      beats[l]   = '0;
      answers[l] = '0;
      if (next_rst_n && sched[l].exists(tb_cycle)) begin
        beats[l] = sched[l][tb_cycle];
        beats[l].stamp = wt_stamp_t'(tb_cycle - 2);
      end
      if (next_rst_n && decide_at[l].exists(tb_cycle)) begin
        answers[l] = decide_at[l][tb_cycle];
        decide_at[l].delete(tb_cycle);
      end
      if (!next_rst_n && sched[l].exists(tb_cycle)) begin
        // a frame that meets the reset is discarded whole
        int     cut_frame;
        longint k;
        cut_frame = sched_frame[l][tb_cycle];
        k = tb_cycle;
        while (sched[l].exists(
            k
        ) && sched_frame[l][k] == cut_frame) begin
          sched[l].delete(k);
          sched_frame[l].delete(k);
          k++;
        end
      end
    end

    if (next_rst_n) begin
      if (!rst_n) begin
        model_reset();
      end
      model_step(beats, answers, wt_stamp_t'(tb_cycle), versions, tb_cycle);
    end else begin
      model_reset();
    end

    rx_beat <= beats;
    decide <= answers;
    cycle <= wt_stamp_t'(tb_cycle);
    ver <= versions;
    rst_n <= next_rst_n;
  end

  // WATCHDOG
  initial begin
    wait (tb_cycle > WATCHDOG_CYCLES);
    $display("FAIL tb_wt_arb: watchdog at cycle %0d", tb_cycle);
    $fatal(1, "watchdog");
  end

  // DIRECTED CHECK HELPERS
  int phase_wins = 0;  // index into wins where the current phase starts

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic line_reset(int cycles);
    /*verilator no_inline_task*/
    reset_request = 1'b1;
    wait_cycles(cycles);
    reset_request = 1'b0;
    phase_wins = wins.size();
    all_events.delete();
    all_records.delete();
  endtask

  function automatic int count_wins(int feed, u64 seq, int lane);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    for (int k = phase_wins; k < wins.size(); k++) begin
      if (wins[k].feed == feed && wins[k].seq == seq && (lane < 0 || wins[k].lane == lane)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic void expect_wins(string what, int feed, u64 seq, int lane, int n);
    /*verilator no_inline_task*/
    int got;
    got = count_wins(feed, seq, lane);
    if (got != n) begin
      fail($sformatf(
           "%s: feed %0d seq %0d won %0d times on lane %0d, expected %0d",
           what,
           feed,
           seq,
           got,
           lane,
           n
           ));
    end
  endfunction

  function automatic int count_events(string kind, int feed, u64 seq, u64 run);
    /*verilator no_inline_task*/
    string pattern;
    int    n;
    pattern = $sformatf("%s lane=", kind);
    n = 0;
    foreach (all_events[k]) begin
      string head;
      string tail;
      head = all_events[k].substr(0, pattern.len() - 1);
      tail = $sformatf("feed=%0d", feed);
      if (head == pattern && has(
              all_events[k], tail
          ) && has(
              all_events[k], $sformatf("seq=%0d count=%0d", seq, run)
          )) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic bit has(string text, string part);
    for (int k = 0; k + part.len() <= text.len(); k++) begin
      if (text.substr(k, k + part.len() - 1) == part) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void expect_events(string what, string kind, int feed, u64 seq, u64 run,
                                        int n);
    /*verilator no_inline_task*/
    int got;
    got = count_events(kind, feed, seq, run);
    if (got != n) begin
      fail($sformatf(
           "%s: %0d %s events for feed %0d seq %0d count %0d, expected %0d",
           what,
           got,
           kind,
           feed,
           seq,
           run,
           n
           ));
    end
  endfunction

  // Send a frame with defaults and return its header cycle
  function automatic longint send(int lane, longint at, int feed, u64 seq, bit bad = 1'b0,
                                  int hl_length = 8);
    /*verilator no_inline_task*/
    frame_t fr;
    fr = frame(feed, seq);
    fr.fcs_bad = bad;
    fr.hl_length = hl_length;
    fr.pre = 1;
    fr.hl_in_hdr = 1'b0;
    fr.body = 1;
    return put(lane, at - 1, fr);
  endfunction

  // DIRECTED TESTS
  task automatic test_first_access();
    /*verilator no_inline_task*/
    longint t;
    line_reset(3);
    // header beat in the first cycle after reset
    t = tb_cycle + 1;
    void'(send(0, t, 0, 1000));
    void'(send(1, t + 20, 0, 1001));
    void'(send(1, t + 40, 0, 1000));
    wait_cycles(70);
    expect_wins("first access", 0, 1000, 0, 1);
    expect_wins("first access", 0, 1001, 1, 1);
    expect_wins("first access duplicate", 0, 1000, -1, 1);
  endtask

  task automatic test_duplicates();
    /*verilator no_inline_task*/
    longint t;
    line_reset(2);
    close_mode = 0;
    t = tb_cycle + 5;
    void'(send(0, t, 1, 5000));
    void'(send(0, t + 10, 1, 5001));
    void'(send(1, t + 30, 1, 5001));
    void'(send(1, t + 40, 1, 5002));
    void'(send(0, t + 45, 1, 5002));
    // same cycle, then one and two cycles apart in both orders
    void'(send(0, t + 60, 1, 5003));
    void'(send(1, t + 60, 1, 5003));
    void'(send(0, t + 80, 1, 5004));
    void'(send(1, t + 81, 1, 5004));
    void'(send(1, t + 100, 1, 5005));
    void'(send(0, t + 101, 1, 5005));
    void'(send(0, t + 120, 1, 5006));
    void'(send(1, t + 122, 1, 5006));
    void'(send(1, t + 140, 1, 5007));
    void'(send(0, t + 142, 1, 5007));
    wait_cycles(180);
    expect_wins("duplicate", 1, 5001, 0, 1);
    expect_wins("duplicate", 1, 5001, 1, 0);
    expect_wins("duplicate", 1, 5002, 1, 1);
    expect_wins("duplicate", 1, 5002, 0, 0);
    expect_wins("same cycle", 1, 5003, 0, 1);
    expect_wins("same cycle", 1, 5003, 1, 0);
    expect_wins("one apart", 1, 5004, 0, 1);
    expect_wins("one apart", 1, 5004, 1, 0);
    expect_wins("one apart", 1, 5005, 1, 1);
    expect_wins("one apart", 1, 5005, 0, 0);
    expect_wins("two apart", 1, 5006, 0, 1);
    expect_wins("two apart", 1, 5006, 1, 0);
    expect_wins("two apart", 1, 5007, 1, 1);
    expect_wins("two apart", 1, 5007, 0, 0);
  endtask

  task automatic test_gap_fill();
    /*verilator no_inline_task*/
    longint t;
    frame_t fr;
    line_reset(2);
    t = tb_cycle + 5;
    void'(send(0, t, 2, 64'hffff_ffc0));
    void'(send(0, t + 10, 2, 64'hffff_ffc3));
    // gap fill from line B while line A carries the next story
    fr = frame(2, 64'hffff_ffc4);
    fr.hl_length = 120;
    fr.pre = 1;
    void'(put(0, t + 20, fr));
    void'(send(1, t + 25, 2, 64'hffff_ffc1));
    void'(send(1, t + 32, 2, 64'hffff_ffc2));
    void'(send(0, t + 60, 2, 64'hffff_ffc1));
    wait_cycles(90);
    expect_wins("gap", 2, 64'hffff_ffc3, 0, 1);
    expect_events("gap", "WT_EV_GAP", 2, 64'hffff_ffc1, 2, 1);
    expect_wins("gap fill", 2, 64'hffff_ffc1, 1, 1);
    expect_wins("gap fill", 2, 64'hffff_ffc2, 1, 1);
    expect_wins("gap fill copy", 2, 64'hffff_ffc1, 0, 0);
  endtask

  task automatic test_stale();
    /*verilator no_inline_task*/
    longint t;
    u64 first;
    line_reset(2);
    first = 64'h0000_0001_0000_0000 - 64'd20;
    t = tb_cycle + 5;
    // 70 in-order stories carry the base across a 2^32 boundary
    for (int k = 0; k < 70; k++) begin
      void'(send(k % 2, t + 6 * k, 3, first + u64'(k)));
    end
    void'(send(1, t + 430, 3, first + 5));
    void'(send(0, t + 440, 3, first + 30));
    wait_cycles(470);
    for (int k = 0; k < 70; k++) begin
      expect_wins("in order", 3, first + u64'(k), -1, 1);
    end
    expect_wins("stale", 3, first + 5, -1, 1);
    expect_wins("in window duplicate", 3, first + 30, -1, 1);

    // a header one cycle after a slide, in the slot the slide freed at the top
    t = tb_cycle + 5;
    void'(send(0, t, 3, first + 70));
    void'(send(1, t + 1, 3, first + 86));
    void'(send(0, t + 20, 3, first + 97));
    void'(send(1, t + 21, 3, first + 110));
    wait_cycles(40);
    expect_wins("freed slot", 3, first + 86, 1, 1);
    expect_wins("freed slot", 3, first + 110, 1, 1);
    expect_events("freed slot", "WT_EV_GAP", 3, first + 71, 15, 1);
  endtask

  task automatic test_fcs_revert_close();
    /*verilator no_inline_task*/
    longint t;
    line_reset(2);
    t = tb_cycle + 5;
    void'(send(0, t, 0, 700));
    wait_cycles(20);

    // bad FCS answered with revert, later copy wins and the revert is reported
    close_mode = 1;
    t = tb_cycle + 2;
    void'(send(0, t, 0, 701, 1'b1));
    void'(send(1, t + 40, 0, 701));
    wait_cycles(60);
    expect_wins("revert", 0, 701, 0, 1);
    expect_wins("revert later copy", 0, 701, 1, 1);
    expect_events("revert", "WT_EV_REVERT", 0, 701, 1, 1);

    // bad FCS answered with close, later copy is dropped
    close_mode = 2;
    t = tb_cycle + 2;
    void'(send(0, t, 0, 702, 1'b1));
    void'(send(1, t + 40, 0, 702));
    wait_cycles(60);
    expect_wins("close", 0, 702, -1, 1);
    expect_events("close", "WT_EV_REVERT", 0, 702, 1, 0);

    // copy before the verdict is dropped at its header, a copy after a revert wins
    close_mode = 1;
    t = tb_cycle + 2;
    void'(send(0, t, 0, 703, 1'b1, 60));
    void'(send(1, t + 3, 0, 703));
    void'(send(1, t + 40, 0, 703));
    wait_cycles(60);
    expect_wins("copy before verdict", 0, 703, 0, 1);
    expect_wins("copy after revert", 0, 703, 1, 1);

    // the same with close: both copies dropped
    close_mode = 2;
    t = tb_cycle + 2;
    void'(send(0, t, 0, 704, 1'b1, 60));
    void'(send(1, t + 3, 0, 704));
    void'(send(1, t + 40, 0, 704));
    wait_cycles(60);
    expect_wins("copy before close", 0, 704, -1, 1);

    // copies on each cycle around the answer taking effect: exactly one of them wins
    close_mode = 1;
    decide_delay_max = 0;
    for (int k = 0; k < 8; k++) begin
      t = tb_cycle + 2;
      void'(send(0, t, 0, 705 + u64'(k), 1'b1));
      void'(send(1, t + 2 + k, 0, 705 + u64'(k)));
      void'(send(1, t + 20, 0, 705 + u64'(k)));
      wait_cycles(30);
      expect_wins("answer timing", 0, 705 + u64'(k), 1, 1);
    end
    decide_delay_max = 3;
    close_mode = 0;
  endtask

  task automatic test_corrupt_sequence(int mode);
    /*verilator no_inline_task*/
    longint t;
    u64 bogus;
    line_reset(2);
    bogus = 64'd1001 + (64'd1 << 40);
    t = tb_cycle + 5;
    void'(send(0, t, 2, 998));
    void'(send(1, t + 8, 2, 999));
    void'(send(0, t + 16, 2, 1000));
    // one bit error turns 1001 into 1001 + 2^40, and the FCS fails
    close_mode = mode;
    void'(send(0, t + 30, 2, bogus, 1'b1, 40));
    void'(send(0, t + 50, 2, 1002));
    void'(send(1, t + 56, 2, 1002));
    void'(send(1, t + 70, 2, 1003));
    void'(send(0, t + 71, 2, 1003));
    void'(send(1, t + 90, 2, 1001));
    void'(send(0, t + 100, 2, 1004));
    wait_cycles(130);
    expect_wins("corrupt sequence", 2, bogus, 0, 1);
    expect_wins("after corrupt", 2, 1002, 0, 1);
    expect_wins("after corrupt", 2, 1002, 1, 0);
    expect_wins("after corrupt", 2, 1003, 1, 1);
    expect_wins("after corrupt", 2, 1003, 0, 0);
    expect_wins("after corrupt", 2, 1001, 1, 1);
    expect_wins("after corrupt", 2, 1004, 0, 1);
    expect_events("after corrupt", "WT_EV_GAP", 2, 1001, 1, 1);
    expect_events("after corrupt", "WT_EV_REVERT", 2, bogus, 1, 0);
    close_mode = 0;
  endtask

  task automatic test_jump();
    /*verilator no_inline_task*/
    longint t;
    u64 far;
    line_reset(2);
    far = 64'd500 + (64'd1 << 20);
    t   = tb_cycle + 5;
    void'(send(0, t, 3, 500));
    void'(send(0, t + 10, 3, 501));
    // a real jump with a good FCS moves the window at its verdict
    void'(send(1, t + 20, 3, far));
    void'(send(0, t + 24, 3, far));
    void'(send(1, t + 60, 3, far + 1));
    void'(send(0, t + 70, 3, 502));
    void'(send(0, t + 80, 3, far + 1));
    // two provisional entries on both lines at once, one above the other
    void'(send(0, t + 100, 3, far + 200));
    void'(send(1, t + 101, 3, far + 100));
    void'(send(0, t + 140, 3, far + 150));
    void'(send(1, t + 150, 3, far + 201));
    wait_cycles(190);
    expect_wins("jump", 3, far, 1, 1);
    expect_wins("jump copy", 3, far, 0, 0);
    expect_events("jump", "WT_EV_GAP", 3, 502, far - 502, 1);
    expect_wins("after jump", 3, far + 1, 1, 1);
    expect_wins("old after jump", 3, 502, -1, 0);
    expect_wins("two provisional", 3, far + 200, 0, 1);
    expect_wins("two provisional", 3, far + 100, 1, 1);
    expect_wins("two provisional", 3, far + 201, 1, 1);
  endtask

  task automatic test_shapes();
    /*verilator no_inline_task*/
    longint t;
    frame_t fr;
    line_reset(2);
    t = tb_cycle + 5;
    // both lanes start one fresh feed in the same cycle
    void'(send(0, t, 1, 300));
    void'(send(1, t, 1, 310));
    void'(send(1, t + 10, 0, 77));
    void'(send(0, t + 30, 1, 301));
    void'(send(1, t + 40, 1, 310));
    // header, headline and end of frame in one beat
    fr = frame(0, 78);
    fr.hl_length = 3;
    fr.hl_in_hdr = 1'b1;
    fr.body = 0;
    fr.pre = 2;
    void'(put(0, t + 50, fr));
    // frame ends at the header beat, and frames cut inside the headline
    fr = frame(0, 79);
    fr.trunc_at = -2;
    void'(put(1, t + 60, fr));
    fr = frame(0, 80);
    fr.hl_length = 40;
    fr.trunc_at = 2;
    void'(put(0, t + 70, fr));
    fr = frame(0, 81);
    fr.hl_length = 40;
    fr.hl_in_hdr = 1'b1;
    fr.trunc_at = 0;
    fr.fcs_bad = 1'b1;
    void'(put(1, t + 90, fr));
    // a header of a feed in the cycle after its first header is held provisionally
    void'(send(0, t + 100, 2, 900));
    void'(send(1, t + 101, 2, 903));
    void'(send(1, t + 110, 3, 950));
    void'(send(0, t + 111, 3, 950));
    wait_cycles(130);
    expect_wins("shared start", 1, 300, 0, 1);
    expect_wins("shared start", 1, 310, 1, 1);
    expect_wins("shared start copy", 1, 310, -1, 1);
    expect_wins("one beat frame", 0, 78, 0, 1);
    expect_wins("held after start", 2, 903, 1, 1);
    expect_events("held after start", "WT_EV_GAP", 2, 901, 2, 1);
    expect_wins("start copy next cycle", 3, 950, 1, 1);
    expect_wins("start copy next cycle", 3, 950, 0, 0);
    expect_wins("truncated", 0, 79, 1, 1);
    expect_wins("truncated", 0, 80, 0, 1);
  endtask

  // RANDOM TRAFFIC
  // Both lines carry one master stream with their own drops, FCS errors, corrupted sequences,
  // retransmissions, swaps, truncations and timing. In lockstep, line B follows line A's frame
  // shapes within a few cycles, so copies meet on the same and adjacent cycles.
  typedef struct {
    int messages;
    int drop_percent;
    int fcs_percent;
    int jump_per_mille;     // jumps just past the window's future part
    int far_per_mille;      // jumps far above the window
    int corrupt_per_mille;  // one bit flipped in the sequence, FCS bad
    bit lockstep;
    int reset_at;           // cycles after the start, 0 for none
  } traffic_t;

  task automatic test_random(traffic_t knobs);
    /*verilator no_inline_task*/
    u64     next_seq    [FEEDS];
    frame_t master      [    $];
    frame_t copies      [LANES] [$];
    longint cursor      [LANES];
    longint last;
    longint reset_cycle;

    line_reset(2);
    for (int g = 0; g < FEEDS; g++) begin
      case (rnd(
          3
      ))
        0: next_seq[g] = u64'(rnd(1000));
        1: next_seq[g] = (u64'(1 + rnd(8)) << 32) - u64'(rnd(200));
        default: next_seq[g] = rnd64() >> 2;
      endcase
    end
    for (int k = 0; k < knobs.messages; k++) begin
      int g;
      frame_t fr;
      g = rnd(FEEDS);
      if (rnd(100) < 3) begin
        next_seq[g] += u64'(1 + rnd(6));
      end
      if (rnd(1000) < knobs.jump_per_mille) begin
        next_seq[g] += u64'(14 + rnd(40));
      end
      if (rnd(1000) < knobs.far_per_mille) begin
        next_seq[g] += u64'(60 + rnd(300));
      end
      fr = frame(g, next_seq[g]);
      next_seq[g]++;
      fr.pre = 1 + rnd(3);
      fr.hl_in_hdr = rnd(2) == 1;
      fr.body = rnd(4);
      if (rnd(10) == 0) begin
        fr.hl_length = 1 + rnd(256);
      end
      master.push_back(fr);
    end

    for (int l = 0; l < LANES; l++) begin
      foreach (master[k]) begin
        frame_t fr;
        if (rnd(100) < knobs.drop_percent) begin
          continue;
        end
        fr = master[k];
        if (!knobs.lockstep) begin
          fr.pre = 1 + rnd(3);
          fr.hl_in_hdr = rnd(2) == 1;
          fr.body = rnd(4);
        end
        fr.fcs_bad = rnd(100) < knobs.fcs_percent;
        if (rnd(100) < 3) begin
          fr.trunc_at = rnd(3) - 2;
        end
        if (rnd(1000) < knobs.corrupt_per_mille) begin
          // a bit error in the sequence field, caught only by the FCS
          fr.seq ^= u64'(1) << rnd(knobs.lockstep ? 8 : 64);
          fr.fcs_bad = 1'b1;
        end
        copies[l].push_back(fr);
        if (rnd(100) < 2) begin
          fr.fcs_bad = rnd(100) < knobs.fcs_percent;
          copies[l].insert(copies[l].size() - rnd(2), fr);
        end
        if (rnd(100) < 2 && copies[l].size() > 2 && !knobs.lockstep) begin
          frame_t swap;
          swap = copies[l][copies[l].size()-1];
          copies[l][copies[l].size()-1] = copies[l][copies[l].size()-2];
          copies[l][copies[l].size()-2] = swap;
        end
      end
    end

    if (knobs.lockstep) begin
      // frames of one message side by side, line B up to three cycles either way
      int b;
      cursor[0] = tb_cycle + 8;
      cursor[1] = tb_cycle + 8;
      b = 0;
      foreach (copies[0][a]) begin
        longint span;
        longint start;
        span = frame_beats(copies[0][a]);
        void'(put(0, cursor[0], copies[0][a]));
        while (b < copies[1].size() && copies[1][b].seq != copies[0][a].seq &&
               copies[1][b].feed == copies[0][a].feed && copies[1][b].seq < copies[0][a].seq) begin
          b++;
        end
        if (b < copies[1].size()) begin
          start = cursor[0] + rnd(7) - 3;
          if (start < cursor[1]) begin
            start = cursor[1];
          end
          void'(put(1, start, copies[1][b]));
          cursor[1] = start + frame_beats(copies[1][b]) + 5;
          b++;
        end
        cursor[0] += ((span < 5) ? 5 : span) + 6 + rnd(3);
      end
    end else begin
      cursor[0] = tb_cycle + 3;
      cursor[1] = tb_cycle + 3 + rnd(60);
      for (int l = 0; l < LANES; l++) begin
        foreach (copies[l][k]) begin
          longint span;
          span = frame_beats(copies[l][k]);
          void'(put(l, cursor[l], copies[l][k]));
          cursor[l] += ((span < 5) ? 5 : span) + rnd(4);
          if (rnd(50) == 0) begin
            cursor[l] += rnd(80);
          end
        end
      end
    end
    last = (cursor[0] > cursor[1]) ? cursor[0] : cursor[1];

    if (knobs.reset_at > 0) begin
      reset_cycle = tb_cycle + knobs.reset_at;
      wait (tb_cycle >= reset_cycle);
      reset_request = 1'b1;
      wait_cycles(3);
      reset_request = 1'b0;
    end
    wait (tb_cycle >= last + 40);
  endtask

  task automatic test_place();
    /*verilator no_inline_task*/
    longint t;
    frame_t fr;
    line_reset(2);
    t = tb_cycle + 5;
    void'(send(0, t, 1, 1000));
    void'(send(1, t + 10, 1, 1040));
    void'(send(0, t + 20, 1, 1060));
    // above the window, and the window reaches it before its good FCS
    fr = frame(1, 1090);
    fr.pre = 1;
    fr.hl_length = 200;
    void'(put(0, t + 30, fr));
    void'(send(1, t + 40, 1, 1070));
    void'(send(1, t + 46, 1, 1080));
    wait_cycles(90);
    expect_wins("placed inside", 1, 1090, 0, 1);
    expect_events("placed inside", "WT_EV_GAP", 1, 1081, 9, 1);
    // above the window, and the window passes it before its good FCS
    t = tb_cycle + 5;
    fr = frame(1, 1200);
    fr.pre = 1;
    fr.hl_length = 256;
    fr.body = 40;
    void'(put(0, t, fr));
    void'(send(1, t + 4, 1, 1100));
    for (int k = 0; k < 10; k++) begin
      void'(send(1, t + 10 + 6 * k, 1, 1116 + 16 * u64'(k)));
    end
    void'(send(1, t + 90, 1, 1200));
    wait_cycles(120);
    expect_wins("passed by the window", 1, 1200, 0, 1);
    expect_wins("passed by the window copy", 1, 1200, 1, 0);
    expect_wins("window chain", 1, 1260, 1, 1);
  endtask

  // An answer that comes after its story slot was reused names the full story number, so it
  // must not touch the slot's new story. wt_ord breaks the contract here, so assertions are off.
  task automatic test_late_decide();
    /*verilator no_inline_task*/
    longint t;
    line_reset(2);
    t = tb_cycle + 5;
    hold_until[1] = t + 140;
    hold_close[1] = 1'b1;
    hold_until[17] = t + 150;
    hold_close[17] = 1'b0;
    for (int k = 0; k < 20; k++) begin
      void'(send(k % 2, t + 6 * k, 2, 10 + u64'(k), k == 1 || k == 17));
    end
    wait (tb_cycle >= t + 137);
    $assertoff;
    wait (tb_cycle >= t + 144);
    $asserton;
    wait (tb_cycle >= t + 160);
    t = tb_cycle + 2;
    void'(send(1, t, 2, 11));
    void'(send(0, t + 6, 2, 27));
    wait_cycles(20);
    expect_wins("late answer ignored", 2, 11, -1, 1);
    expect_wins("late answer ignored", 2, 27, -1, 2);
    expect_events("late answer ignored", "WT_EV_REVERT", 2, 27, 1, 1);
    expect_events("late answer ignored", "WT_EV_REVERT", 2, 11, 1, 0);
  endtask

  // A long story on line A while line B wins more than sixteen stories: its verdict and its
  // revert must still find it.
  task automatic test_long_story();
    /*verilator no_inline_task*/
    longint t;
    frame_t fr;
    line_reset(2);
    close_mode = 1;
    t = tb_cycle + 5;
    void'(send(0, t, 0, 400));
    fr = frame(0, 401);
    fr.pre = 1;
    fr.hl_length = 256;
    fr.body = 120;
    fr.fcs_bad = 1'b1;
    void'(put(0, t + 10, fr));
    for (int k = 0; k < 20; k++) begin
      void'(send(1, t + 12 + 6 * k, 0, 402 + u64'(k)));
    end
    void'(send(1, t + 200, 0, 401));
    wait_cycles(230);
    expect_wins("long story", 0, 401, 0, 1);
    expect_events("long story revert", "WT_EV_REVERT", 0, 401, 1, 1);
    expect_wins("long story copy after revert", 0, 401, 1, 1);
    close_mode = 0;
  endtask

  // Truncated winners log one TRUNC record each, stamped with the frame's last beat; a
  // truncated copy that loses logs nothing.
  task automatic test_trunc_event();
    /*verilator no_inline_task*/
    longint    t;
    longint    first;
    frame_t    cut;
    frame_t    copy;
    frame_t    bare;
    wt_event_t expected[$];
    wt_event_t record;
    int        found;
    line_reset(2);
    close_mode = 1;
    t = tb_cycle + 5;
    void'(send(0, t, 1, 500));

    cut = frame(1, 501);
    cut.hl_length = 40;
    cut.pre = 1;
    cut.hl_in_hdr = 1'b0;
    cut.trunc_at = 1;
    first = t + 10;
    void'(put(1, first, cut));
    record = '0;
    record.kind = WT_EV_TRUNC;
    record.lane = 1'b1;
    record.feed = 2'd1;
    record.story = 8'd1;
    record.seq = 501;
    record.story_id = cut.story_id;
    record.tod_frame = cut.tod;
    record.cycle = wt_stamp_t'(first + frame_beats(cut) - 1 - 2);
    expected.push_back(record);

    copy = cut;
    copy.story_id = rnd64();
    void'(put(0, t + 30, copy));

    bare = frame(2, 7);
    bare.pre = 2;
    bare.trunc_at = -2;
    first = t + 50;
    void'(put(0, first, bare));
    record = '0;
    record.kind = WT_EV_TRUNC;
    record.lane = 1'b0;
    record.feed = 2'd2;
    record.story = 8'd2;
    record.seq = 7;
    record.story_id = bare.story_id;
    record.tod_frame = bare.tod;
    record.cycle = wt_stamp_t'(first + 2 - 2);
    expected.push_back(record);

    wait_cycles(80);
    expect_wins("truncated winner", 1, 501, 1, 1);
    expect_wins("truncated copy", 1, 501, 0, 0);
    expect_wins("truncated at header", 2, 7, 0, 1);
    found = 0;
    foreach (all_records[k]) begin
      if (all_records[k].kind == WT_EV_TRUNC) begin
        int match[$];
        found++;
        match = expected.find_first_index(x) with (x == all_records[k]);
        if (match.size() == 0) begin
          fail($sformatf("trunc event: unexpected record %p", all_records[k]));
        end else begin
          expected.delete(match[0]);
        end
      end
    end
    foreach (expected[k]) begin
      fail($sformatf("trunc event: record missing %p", expected[k]));
    end
    if (found != 2) begin
      fail($sformatf("trunc event: %0d TRUNC records, expected 2", found));
    end
    close_mode = 0;
  endtask

  task automatic test_scrub();
    /*verilator no_inline_task*/
    longint t;
    line_reset(2);
    close_mode = 2;
    t = tb_cycle + 5;
    void'(send(0, t, 0, 100));
    void'(send(0, t + 10, 0, 160));
    // above the window, bad FCS, closed, then reached by the window
    void'(send(0, t + 20, 0, 190, 1'b1));
    void'(send(1, t + 30, 0, 176));
    void'(send(1, t + 50, 0, 190));
    void'(send(1, t + 60, 0, 191));
    wait_cycles(80);
    expect_wins("closed provisional", 0, 190, 0, 1);
    expect_wins("closed provisional copy", 0, 190, 1, 0);
    expect_wins("after closed provisional", 0, 191, 1, 1);
    close_mode = 0;
  endtask

  // MAIN
  initial begin
    int seed;
    int messages;
    seed = 1;
    messages = 2000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("messages=%d", messages));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (u64'(seed) * 64'hd1b5_4a32_d192_ed03);
    void'(rnd64());
    for (int c = 0; c < WT_COUNTERS; c++) begin
      got_count[c] = 0;
    end
    for (int c = 0; c < C_COVERS; c++) begin
      covered[c] = 0;
    end
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < LANES; l++) begin
        last_won[b][l] = 0;
        last_won_feed[b][l] = 0;
        last_won_seq[b][l] = 0;
      end
    end
    model_reset();
    rx_beat = '0;
    decide = '0;
    cycle = '0;
    ver = '0;

    wait_cycles(4);
    test_first_access();
    test_duplicates();
    test_gap_fill();
    test_stale();
    test_fcs_revert_close();
    test_corrupt_sequence(1);
    test_corrupt_sequence(2);
    test_jump();
    test_shapes();
    test_scrub();
    test_trunc_event();
    test_place();
    test_late_decide();
    test_long_story();
    test_random('{messages: messages, drop_percent: 12, fcs_percent: 6, jump_per_mille: 6,
                far_per_mille: 3, corrupt_per_mille: 8, lockstep: 0, reset_at: 0});
    test_random('{messages: messages, drop_percent: 10, fcs_percent: 8, jump_per_mille: 10,
                far_per_mille: 2, corrupt_per_mille: 8, lockstep: 1, reset_at: 0});
    test_random('{messages: messages, drop_percent: 20, fcs_percent: 25, jump_per_mille: 40,
                far_per_mille: 10, corrupt_per_mille: 20, lockstep: 0, reset_at: 0});
    test_random('{messages: messages / 2, drop_percent: 10, fcs_percent: 8, jump_per_mille: 10,
                far_per_mille: 3, corrupt_per_mille: 8, lockstep: 1, reset_at: 500 + rnd(1500)
                });
    wait_cycles(EVENT_LAG * 4);
    reconcile(tb_cycle, "end");

    for (int c = 0; c < C_COVERS; c++) begin
      cover_e name;
      name = cover_e'(c);
      $display("covered %-18s %0d", name.name(), covered[c]);
      if (covered[c] == 0) begin
        fail($sformatf("model path %s never taken", name.name()));
      end
    end
    if (errors == 0) begin
      $display("PASS tb_wt_arb (seed %0d, %0d cycles, %0d frames, %0d wins)", seed, tb_cycle,
               frames, wins.size());
      $finish;
    end else begin
      $display("FAIL tb_wt_arb: %0d errors, first: %s", errors, first_error);
      $fatal(1, "tb_wt_arb failed");
    end
  end

endmodule
