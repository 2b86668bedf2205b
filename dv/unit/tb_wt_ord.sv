// Unit testbench of wt_ord against a cycle model of the order scheduling rules.
module tb_wt_ord;
  import wt_pkg::*;

  localparam int unsigned MaxCycles = 400000;
  localparam int N = 80;
  localparam int FireLead = N - int'(WT_LAT_ORD);  // trigger stamp to the fire at the port

  logic clk;
  logic rst_n;
  wt_fire_t [1:0] fire;
  wt_story_rec_t [1:0] story;
  wt_verdict_t [1:0] verdict;
  wt_twr_t twr;
  wt_ver_t ver;
  wt_settings_t settings;
  logic kill_pin;
  logic kill_set;
  logic kill_clear;
  logic second_tick;
  wt_stamp_t cycle;
  wt_tod_t tod_sampled;
  wt_stamp_t [1:0] hist_stamp;
  wt_tod_t [1:0] hist_tod;
  logic [63:0] ord_tdata;
  logic [7:0] ord_tkeep;
  logic ord_tvalid;
  logic ord_tlast;
  logic ord_tuser;
  logic ord_tready;
  wt_decide_t [1:0] decide;
  logic [WT_RULES-1:0] rearm;
  logic kill_active;
  wt_event_req_t event_out;
  wt_busy_t busy;
  logic [WT_COUNTERS-1:0][1:0] count;

  wt_ord #(
      .CFG(WT_CFG_FULL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fire(fire),
      .story(story),
      .verdict(verdict),
      .twr(twr),
      .ver(ver),
      .settings(settings),
      .kill_pin(kill_pin),
      .kill_set(kill_set),
      .kill_clear(kill_clear),
      .second_tick(second_tick),
      .cycle(cycle),
      .tod_sampled(tod_sampled),
      .hist_stamp(hist_stamp),
      .hist_tod(hist_tod),
      .ord_tdata(ord_tdata),
      .ord_tkeep(ord_tkeep),
      .ord_tvalid(ord_tvalid),
      .ord_tlast(ord_tlast),
      .ord_tuser(ord_tuser),
      .ord_tready(ord_tready),
      .decide(decide),
      .rearm(rearm),
      .kill_active(kill_active),
      .event_out(event_out),
      .busy(busy),
      .count(count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TIME SOURCE
  // Stands in for wt_time: a free-running cycle count, the ToD of the previous cycle and
  // the history read one cycle after its stamp.
  int now = 0;
  int errors = 0;

  function automatic longint tod_value(input int stamp);
    return 64'h0000_0005_0000_0000 + 64'(stamp & 16'hffff) * 64'd37;
  endfunction

  assign cycle = 16'(now);
  assign tod_sampled = tod_value(now - 1);

  always @(posedge clk) begin
    now <= now + 1;
    for (int l = 0; l < 2; l++) hist_tod[l] <= tod_value(hist_stamp[l]);
    if (now > MaxCycles) begin
      $display("FAIL tb_wt_ord: watchdog at cycle %0d", now);
      $fatal(1);
    end
  end

  // The unit registers the fire at its port, so the model takes it a cycle later.
  wt_fire_t [1:0] fire_seen;

  always @(posedge clk) fire_seen <= rst_n ? fire : '0;

  // RULE UNIT ARMED FLAGS
  // Stands in for the armed flags of wt_rule. The rule unit takes the rearm pin of cycle y into
  // its flags at the closing edge and reads them for the fire record that reaches this port in
  // cycle y + 2.
  localparam int RuleArmLag = 2;
  int rearm_port_cycle[int];  // first port cycle whose fire sees the re-arm, by rule

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < int'(WT_RULES); r++) begin
        if (rearm[r] && !rearm_port_cycle.exists(r)) rearm_port_cycle[r] = now + RuleArmLag;
      end
    end
  end

  function automatic bit armed_at_port(input int rule, input int at_cycle);
    return rearm_port_cycle.exists(rule) && rearm_port_cycle[rule] <= at_cycle;
  endfunction

  int test_errors = 0;  // errors of the current test

  function automatic void fail(input string msg);
    errors++;
    test_errors++;
    if (errors < 30 || test_errors <= 8) $display("ERROR at cycle %0d: %s", now, msg);
  endfunction

  // REFERENCE MODEL
  // Written from the order scheduling rules: picks two cycles ahead of the slot, further
  // orders offered from their creation, protected replays, story age and record stamps.
  localparam int ModeEnqueue = 0;
  localparam int ModeRetract = 1;
  localparam int StaleAge = 96;
  localparam int DoneKept = 8;

  typedef struct {
    bit valid;
    int lane;
    int feed;
    longint seq;
    longint story_id;
    longint tod_frame;
    bit bank;
    bit tver;
    bit fired;
  } m_story_t;

  typedef struct {
    int story;
    int lane;
    int feed;
    longint seq;
    longint story_id;
    longint tod_frame;
    bit bank;
    bit tver;
    int stamp;
    longint tod_trigger;
    int rule;
    int tmpl;
    bit oneshot;
    bit first;
    bit retracted;
  } m_order_t;

  typedef struct {
    int mode;
    int at;
    bit [255:0] rules;
    m_order_t base;
  } m_vec_t;

  typedef struct {
    m_order_t o;
    longint order_id;
    int words;
    int start;
    int natural_end;
    int end_cycle;
    bit ended;
    wt_event_e end_kind;
    bit first;
    bit replay;
    bit stale;
    bit [7:0] last_keep;
    wt_tmpl_desc_t desc;
    int uid;
  } m_rec_t;

  typedef struct {
    bit [63:0] data;
    bit [7:0] keep;
    bit last;
    bit user;
    int owner;
  } m_beat_t;

  typedef struct {
    bit valid;
    int story;
    bit [255:0] done;
    m_order_t list[$];
    int extra;
  } m_open_t;

  bit model_on;
  int m_uid = 0;
  longint m_id_now;
  bit [7:0] m_tdata[2][256][128];
  wt_tmpl_desc_t m_desc[2][256];
  int m_map_tmpl[2][256];
  bit m_map_oneshot[2][256];
  m_story_t m_story[256];
  bit m_bad[256];
  int m_story_count[256];
  int m_second_count;
  int m_newest;
  longint m_order_id;
  longint m_base_seen;
  bit m_id_loaded;
  bit m_held_first_valid[2];
  m_order_t m_held_first[2];
  bit m_held_full[2];
  int m_held_cycle;
  bit m_held_vec_valid[2];
  m_vec_t m_held_vec[2];
  m_order_t m_firstq[$];
  m_order_t m_furtherq[$];
  bit m_cur_valid[2];
  m_vec_t m_cur[2];
  m_vec_t m_vq0[$];
  m_vec_t m_vq1[$];
  bit m_replay_valid;
  m_order_t m_replay;
  longint m_replay_id;
  m_rec_t m_recs[$];
  m_beat_t m_beat[int];
  m_open_t m_open[2];
  int m_drain_left[2];
  int m_drain_extra[2];
  bit m_kill_q;
  bit m_pin_history[3];
  bit m_twr_pending;
  wt_twr_t m_twr_q;
  bit m_twr_rules_bank;
  bit m_twr_tmpl_bank;
  bit m_exp_decide_valid[2];
  int m_exp_decide_story[2];
  bit m_exp_decide_close[2];
  bit [255:0] m_exp_rearm;
  int m_error_beat_at;
  string m_events[$];
  int m_counts[32];
  int m_completed[string];  // story and rule of orders sent whole
  bit m_completed_id[longint];  // story IDs whose rule 1 order was sent whole
  int completed_story_count[longint];  // running story count when it was

  function automatic int delay_of(input int at_cycle, input int stamp);
    int difference;
    difference = (at_cycle - stamp - N) & 16'hffff;
    return (difference >= 16'h8000) ? 0 : difference;
  endfunction

  function automatic string event_key(input wt_event_e kind, input int story, input int rule,
                                      input int tmpl, input int delay, input int at_cycle);
    return $sformatf("%s s%0d r%0d t%0d d%0d c%0d", kind.name(), story, rule, tmpl, delay,
                     at_cycle & 16'hffff);
  endfunction

  function automatic void m_log(input wt_event_e kind, input m_order_t o, input int at_cycle,
                                input bit replay = 0);
    m_events.push_back(event_key(kind, o.story, o.rule, o.tmpl, delay_of(at_cycle, o.stamp),
                                 at_cycle));
    case (kind)
      WT_EV_ORDER: m_counts[WT_CNT_ORDERS]++;
      WT_EV_ORDER_LATE: begin
        m_counts[WT_CNT_ORDERS]++;
        if (!replay) m_counts[WT_CNT_ORDERS_LATE]++;
      end
      WT_EV_CUT: m_counts[WT_CNT_CUT]++;
      WT_EV_CAP_STORY: m_counts[WT_CNT_CAP_STORY]++;
      WT_EV_CAP_SECOND: m_counts[WT_CNT_CAP_SECOND]++;
      WT_EV_KILLED: m_counts[WT_CNT_KILLED]++;
      WT_EV_QUEUE_FULL: m_counts[WT_CNT_QUEUE_FULL]++;
      WT_EV_RETRACTED: m_counts[WT_CNT_RETRACTED]++;
      WT_EV_UNRETRACTABLE: m_counts[WT_CNT_UNRETRACTABLE]++;
      default: ;
    endcase
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < 256; s++) begin
      m_story[s] = '{default: 0};
      m_bad[s] = 0;
      m_story_count[s] = 0;
    end
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 256; r++) begin
        m_map_tmpl[b][r] = 0;
        m_map_oneshot[b][r] = 1;
        m_desc[b][r] = '0;
        for (int i = 0; i < 128; i++) m_tdata[b][r][i] = '0;
      end
    end
    m_second_count = 0;
    m_newest = 0;
    m_id_loaded = 0;
    for (int l = 0; l < 2; l++) begin
      m_held_first_valid[l] = 0;
      m_held_full[l] = 0;
      m_held_vec_valid[l] = 0;
      m_cur_valid[l] = 0;
      m_open[l].valid = 0;
      m_open[l].list.delete();
      m_drain_left[l] = 0;
      m_drain_extra[l] = 0;
      m_exp_decide_valid[l] = 0;
    end
    m_firstq.delete();
    m_furtherq.delete();
    m_vq0.delete();
    m_vq1.delete();
    m_replay_valid = 0;
    m_recs.delete();
    m_beat.delete();
    m_kill_q = 0;
    m_pin_history = '{0, 0, 0};
    m_twr_pending = 0;
    m_exp_rearm = '0;
    m_error_beat_at = -1;
  endfunction

  function automatic bit m_stale(input int number);
    return ((m_newest - number) & 255) >= StaleAge;
  endfunction

  // a bad verdict in this cycle for a story that is not stale
  function automatic bit m_hit(input int number);
    if (m_stale(number)) return 0;
    for (int l = 0; l < 2; l++) begin
      if (verdict[l].valid && verdict[l].fcs_bad && int'(verdict[l].story) == number) return 1;
    end
    return 0;
  endfunction

  function automatic bit due_reached(input int stamp, input int at_cycle);
    int slack;
    slack = (at_cycle + 2 - stamp - N) & 16'hffff;
    return slack < 16'h8000;
  endfunction

  function automatic bit due_next(input int stamp, input int at_cycle);
    return ((stamp + N) & 16'hffff) == ((at_cycle + 3) & 16'hffff);
  endfunction

  function automatic int lowest(input bit [255:0] rules);
    for (int r = 0; r < 256; r++) if (rules[r]) return r;
    return 0;
  endfunction

  function automatic bit [255:0] oneshot_mask(input bit bank);
    bit [255:0] mask;
    for (int r = 0; r < 256; r++) mask[r] = m_map_oneshot[bank][r];
    return mask;
  endfunction

  // Beat w of an order: template bytes with the three fields patched, order ID last.
  function automatic m_beat_t m_make_beat(input m_rec_t rec, input int word);
    m_beat_t beat;
    for (int k = 0; k < 8; k++) begin
      int position;
      bit [7:0] value;
      position = word * 8 + k;
      value = m_tdata[rec.o.tver][rec.o.tmpl][position];
      if (rec.desc.trigger_en && position >= rec.desc.trigger_offset &&
          position < rec.desc.trigger_offset + 8) begin
        value = 8'(rec.o.tod_trigger >> (8 * (7 - (position - rec.desc.trigger_offset))));
      end
      if (rec.desc.story_id_en && position >= rec.desc.story_id_offset &&
          position < rec.desc.story_id_offset + 8) begin
        value = 8'(rec.o.story_id >> (8 * (7 - (position - rec.desc.story_id_offset))));
      end
      if (rec.desc.order_id_en && position >= rec.desc.order_id_offset &&
          position < rec.desc.order_id_offset + 8) begin
        value = 8'(rec.order_id >> (8 * (7 - (position - rec.desc.order_id_offset))));
      end
      beat.data[8*k+:8] = value;
    end
    beat.last  = (word == rec.words - 1);
    beat.keep  = beat.last ? rec.last_keep : 8'hff;
    beat.user  = 0;
    beat.owner = rec.uid;
    return beat;
  endfunction

  // kind: 1 first order, 2 replay, 3 further order; picked in cycle at_cycle for its slot
  function automatic void m_start(input m_order_t o, input int kind, input int at_cycle);
    m_rec_t rec;
    int length;
    int tail;
    rec.o = o;
    rec.uid = ++m_uid;
    rec.desc = m_desc[o.tver][o.tmpl];
    length = rec.desc.length;
    if (length == 0) length = 1;
    if (length > 128) length = 128;
    rec.words = (length + 7) / 8;
    tail = length - 8 * (rec.words - 1);
    rec.last_keep = 8'((1 << tail) - 1);
    rec.start = at_cycle + 2;
    rec.natural_end = rec.start + rec.words - 1;
    rec.end_cycle = rec.natural_end;
    rec.ended = 0;
    rec.end_kind = WT_EV_ORDER;
    rec.first = (kind == 1);
    rec.replay = (kind == 2);
    rec.stale = 0;
    rec.order_id = (kind == 2) ? m_replay_id : m_id_now;
    for (int w = 0; w < rec.words; w++) m_beat[rec.start+w] = m_make_beat(rec, w);
    m_recs.push_back(rec);
  endfunction

  // Cuts an order at a decision cycle: its beat in the next cycle becomes its last, with tuser.
  function automatic void m_cut(input int index, input wt_event_e kind, input int at_cycle);
    m_recs[index].ended = 1;
    m_recs[index].end_kind = kind;
    m_recs[index].end_cycle = at_cycle + 1;
    m_beat[at_cycle+1].last = 1;
    m_beat[at_cycle+1].user = 1;
    for (int c = at_cycle + 2; c <= m_recs[index].natural_end; c++) begin
      if (m_beat.exists(c) && m_beat[c].owner == m_recs[index].uid) m_beat.delete(c);
    end
  endfunction

  function automatic m_order_t m_entry(input m_vec_t vec, input int rule);
    m_order_t o;
    o = vec.base;
    o.rule = rule;
    o.tmpl = m_map_tmpl[vec.base.bank][rule];
    o.oneshot = m_map_oneshot[vec.base.bank][rule];
    o.first = 0;
    o.retracted = 0;
    return o;
  endfunction

  // One model cycle, at the clock edge that ends cycle c.
  function automatic void model_step(input int c);
    bit kill_now;
    bit pin_sync;
    bit [255:0] rearm_next;
    bit held_first_next_valid[2];
    m_order_t held_first_next[2];
    bit held_full_next[2];
    bit held_vec_next_valid[2];
    m_vec_t held_vec_next[2];
    int first_waiting;
    int further_count_start;
    bit taken[2];
    bit first_soon;
    bit first_head_picked;
    bit further_head_picked;
    bit replay_picked;
    bit replay_stale_before;
    m_order_t further_new[$];
    int issuing;

    rearm_next = '0;
    // the order counter restarts whenever the active base changes
    m_id_now = (!m_id_loaded || settings.order_id_base != m_base_seen) ? settings.order_id_base : m_order_id;
    m_order_id = m_id_now;
    pin_sync = m_pin_history[1];
    kill_now = m_kill_q || pin_sync || kill_set;
    further_count_start = m_furtherq.size();
    first_soon = 0;

    // complete orders: natural last beat on the port in this cycle
    foreach (m_recs[i]) begin
      if (!m_recs[i].ended && m_recs[i].natural_end == c) begin
        m_completed[$sformatf("%0d.%0d", m_recs[i].o.story, m_recs[i].o.rule)] = 1;
        if (m_recs[i].o.rule == 1) begin
          m_completed_id[m_recs[i].o.story_id] = 1;
          completed_story_count[m_recs[i].o.story_id] = story_counter;
        end
        for (int l = 0; l < 2; l++) begin
          if (m_open[l].valid && m_recs[i].o.lane == l && m_recs[i].o.story == m_open[l].story) begin
            m_open[l].done[m_recs[i].o.rule] = 1;
            if (m_open[l].list.size() < DoneKept) m_open[l].list.push_back(m_recs[i].o);
            else m_open[l].extra++;
          end
        end
      end
    end

    // verdicts: decide, and the unretractable records of complete orders
    for (int l = 0; l < 2; l++) begin
      bit match;
      bit busy;
      busy = m_drain_left[l] > 0 || m_drain_extra[l] > 0;
      if (m_drain_left[l] > 0) m_drain_left[l]--;
      else if (m_drain_extra[l] > 0) m_drain_extra[l]--;
      match = verdict[l].valid && m_open[l].valid && m_open[l].story == int'(verdict[l].story);
      m_exp_decide_valid[l] = verdict[l].valid;
      m_exp_decide_story[l] = verdict[l].story;
      m_exp_decide_close[l] = match && m_open[l].done != 0;
      if (match && verdict[l].fcs_bad && m_open[l].done != 0) begin
        int lost;
        lost = m_open[l].extra;
        if (!busy) begin
          foreach (m_open[l].list[i]) m_log(WT_EV_UNRETRACTABLE, m_open[l].list[i], c);
          m_drain_left[l]  = m_open[l].list.size();
          m_drain_extra[l] = m_open[l].extra;
        end else begin
          lost += m_open[l].list.size();
          m_drain_extra[l] += lost;
        end
        m_counts[WT_CNT_UNRETRACTABLE] += lost;
      end
    end

    // INTAKE
    // A first order is created if the share has room at the start of the cycle, counting
    // the held first orders and lane A's first order of this cycle.
    first_waiting = m_firstq.size() + m_held_first_valid[0] + m_held_first_valid[1];
    for (int l = 0; l < 2; l++) begin
      held_first_next_valid[l] = 0;
      held_full_next[l] = 0;
      held_vec_next_valid[l] = 0;
      if (fire_seen[l].valid) begin
        int n;
        bit bad_now;
        bit candidate;
        m_order_t base;
        bit [255:0] rest;
        n = fire_seen[l].story;
        bad_now = m_bad[n] || m_hit(n);
        candidate = !m_story[n].fired && !bad_now;
        m_story[n].fired = 1;
        base = '{default: 0};
        base.story = n;
        base.lane = m_story[n].lane;
        base.feed = m_story[n].feed;
        base.seq = m_story[n].seq;
        base.story_id = m_story[n].story_id;
        base.tod_frame = m_story[n].tod_frame;
        base.bank = m_story[n].bank;
        base.tver = m_story[n].tver;
        base.stamp = fire_seen[l].stamp;
        base.tod_trigger = tod_value(fire_seen[l].stamp);
        rest = fire_seen[l].rules;
        if (candidate) begin
          int r0;
          r0 = lowest(rest);
          held_first_next[l] = base;
          held_first_next[l].rule = r0;
          held_first_next[l].tmpl = m_map_tmpl[base.bank][r0];
          held_first_next[l].oneshot = m_map_oneshot[base.bank][r0];
          held_first_next[l].first = 1;
          if (!m_stale(n) && first_waiting < 8) begin
            held_first_next_valid[l] = 1;
            first_waiting++;
            if (due_next(fire_seen[l].stamp, c)) first_soon = 1;
          end else begin
            held_full_next[l] = 1;
          end
          rest[r0] = 0;
        end
        if (rest != 0) begin
          held_vec_next_valid[l] = 1;
          held_vec_next[l].mode = bad_now ? ModeRetract : ModeEnqueue;
          held_vec_next[l].at = c;
          held_vec_next[l].rules = rest;
          held_vec_next[l].base = base;
        end
        if (bad_now) rearm_next |= fire_seen[l].rules & oneshot_mask(base.bank);
      end
    end

    // held stage: verdict in this cycle, first orders not created
    for (int l = 0; l < 2; l++) begin
      if (m_held_full[l]) m_log(WT_EV_QUEUE_FULL, m_held_first[l], m_held_cycle);
      if (m_held_first_valid[l]) begin
        m_held_first[l].retracted = m_hit(m_held_first[l].story);
        if (m_held_first[l].retracted && m_held_first[l].oneshot)
          rearm_next[m_held_first[l].rule] = 1;
        if (due_next(m_held_first[l].stamp, c)) first_soon = 1;
      end
      if (m_held_vec_valid[l] && m_held_vec[l].mode == ModeEnqueue &&
          m_hit(m_held_vec[l].base.story)) begin
        m_held_vec[l].mode = ModeRetract;
        m_held_vec[l].at = c;
        rearm_next |= m_held_vec[l].rules & oneshot_mask(m_held_vec[l].base.bank);
      end
    end
    if (m_firstq.size() != 0 && due_next(m_firstq[0].stamp, c)) first_soon = 1;

    // queued entries, records and the replay: verdict in this cycle
    foreach (m_firstq[i]) begin
      if (m_hit(m_firstq[i].story)) begin
        if (!m_firstq[i].retracted && m_firstq[i].oneshot) rearm_next[m_firstq[i].rule] = 1;
        m_firstq[i].retracted = 1;
      end
    end
    foreach (m_furtherq[i]) begin
      if (m_hit(m_furtherq[i].story)) begin
        if (!m_furtherq[i].retracted && m_furtherq[i].oneshot) rearm_next[m_furtherq[i].rule] = 1;
        m_furtherq[i].retracted = 1;
      end
    end
    for (int l = 0; l < 2; l++) begin
      if (m_cur_valid[l] && m_cur[l].mode == ModeEnqueue && m_hit(m_cur[l].base.story)) begin
        rearm_next |= m_cur[l].rules & oneshot_mask(m_cur[l].base.bank);
      end
    end
    foreach (m_vq0[i]) begin
      if (m_vq0[i].mode == ModeEnqueue && m_hit(m_vq0[i].base.story)) begin
        rearm_next |= m_vq0[i].rules & oneshot_mask(m_vq0[i].base.bank);
      end
    end
    foreach (m_vq1[i]) begin
      if (m_vq1[i].mode == ModeEnqueue && m_hit(m_vq1[i].base.story)) begin
        rearm_next |= m_vq1[i].rules & oneshot_mask(m_vq1[i].base.bank);
      end
    end
    if (m_replay_valid && m_hit(m_replay.story)) begin
      if (!m_replay.retracted && m_replay.oneshot) rearm_next[m_replay.rule] = 1;
    end

    // EXPANDERS
    for (int l = 0; l < 2; l++) begin
      int source;  // 0 none, 1 current, 2 vector, 3 intake
      m_vec_t work;
      int vq_size;
      vq_size = (l == 0) ? m_vq0.size() : m_vq1.size();
      source  = 0;
      if (m_cur_valid[l]) begin
        source = 1;
        work   = m_cur[l];
      end else if (vq_size != 0) begin
        source = 2;
        work   = (l == 0) ? m_vq0[0] : m_vq1[0];
      end else if (m_held_vec_valid[l]) begin
        source = 3;
        work   = m_held_vec[l];
      end
      // a record that is not taken up waits, or is dropped whole when 4 wait
      if (m_held_vec_valid[l] && source != 3) begin
        if (vq_size < 4 || source == 2) begin
          if (l == 0) m_vq0.push_back(m_held_vec[l]);
          else m_vq1.push_back(m_held_vec[l]);
        end else begin
          m_log(WT_EV_QUEUE_FULL, m_entry(m_held_vec[l], lowest(m_held_vec[l].rules)), c);
        end
      end
      if (source == 2) begin
        if (l == 0) void'(m_vq0.pop_front());
        else void'(m_vq1.pop_front());
      end
      if (source != 0) begin
        int r;
        m_order_t entry;
        r = lowest(work.rules);
        entry = m_entry(work, r);
        if (m_stale(work.base.story)) begin
          m_log(WT_EV_QUEUE_FULL, entry, c);
          m_cur_valid[l] = 0;
        end else begin
          if (work.mode == ModeEnqueue && m_hit(work.base.story)) begin
            work.mode = ModeRetract;
            work.at = c;
          end
          if (work.mode == ModeRetract) begin
            m_log(WT_EV_RETRACTED, entry, work.at);
          end else if (further_count_start + further_new.size() < 24) begin
            further_new.push_back(entry);
          end else begin
            m_log(WT_EV_QUEUE_FULL, entry, c);
          end
          work.rules[r] = 0;
          m_cur_valid[l] = (work.rules != 0);
          m_cur[l] = work;
        end
      end
    end
    foreach (m_vq0[i])
    if (m_vq0[i].mode == ModeEnqueue && m_hit(m_vq0[i].base.story)) begin
      m_vq0[i].mode = ModeRetract;
      m_vq0[i].at   = c;
    end
    foreach (m_vq1[i])
    if (m_vq1[i].mode == ModeEnqueue && m_hit(m_vq1[i].base.story)) begin
      m_vq1[i].mode = ModeRetract;
      m_vq1[i].at   = c;
    end

    // cuts of orders being sent, by a verdict or the sticky kill; their cut beat was issued
    // a cycle ago, so the stream is free for the pick of this cycle
    foreach (m_recs[i]) begin
      bit endable;
      if (m_stale(m_recs[i].o.story)) m_recs[i].stale = 1;
      endable = !m_recs[i].ended && m_recs[i].natural_end > c && m_recs[i].start <= c + 1;
      if (endable && !m_recs[i].stale && m_hit(m_recs[i].o.story)) begin
        if (m_recs[i].o.oneshot) rearm_next[m_recs[i].o.rule] = 1;
        m_cut(i, WT_EV_RETRACTED, c);
      end else if (endable && m_kill_q) begin
        m_cut(i, WT_EV_KILLED, c);
      end
    end

    // START DECISION, for the slot two cycles on
    issuing = -1;
    foreach (m_recs[i]) if (!m_recs[i].ended && m_recs[i].natural_end >= c + 2) issuing = i;
    taken = '{0, 0};
    first_head_picked = 0;
    further_head_picked = 0;
    replay_picked = 0;
    // a replay made by a cut in this cycle is checked for age from the next cycle
    replay_stale_before = m_replay_valid && m_stale(m_replay.story);
    begin
      m_order_t candidate;
      m_order_t further;
      bit have_first;
      bit have_further;
      bit further_from_queue;
      int source;  // 0 queue, 1 lane A held, 2 lane B held
      int winner;  // 0 none, 1 first, 2 replay, 3 further
      m_order_t w;
      bit stream_free;
      have_first = 1;
      source = 0;
      if (m_firstq.size() != 0) candidate = m_firstq[0];
      else if (m_held_first_valid[0]) begin
        candidate = m_held_first[0];
        source = 1;
      end else if (m_held_first_valid[1]) begin
        candidate = m_held_first[1];
        source = 2;
      end else have_first = 0;
      have_further = 1;
      further_from_queue = 1;
      if (m_furtherq.size() != 0) further = m_furtherq[0];
      else if (further_new.size() != 0) begin
        further = further_new[0];
        further_from_queue = 0;
      end else have_further = 0;
      winner = 0;
      if (have_first && due_reached(candidate.stamp, c)) begin
        winner = 1;
        w = candidate;
      end else if (m_replay_valid && !first_soon) begin
        winner = 2;
        w = m_replay;
      end else if (have_further && due_reached(further.stamp, c) && !first_soon) begin
        winner = 3;
        w = further;
      end
      stream_free = (winner == 1) ?
          !(issuing >= 0 && (m_recs[issuing].first || m_recs[issuing].replay)) : (issuing < 0);
      if (winner != 0 && stream_free) begin
        int second_now;
        wt_event_e drop_kind;
        bit drop;
        second_now = second_tick ? 0 : m_second_count;
        drop = 1;
        if (!m_stale(w.story) && (w.retracted || m_hit(w.story))) drop_kind = WT_EV_RETRACTED;
        else if (m_stale(w.story)) drop_kind = WT_EV_QUEUE_FULL;
        else if (kill_now) drop_kind = WT_EV_KILLED;
        else if (winner != 2 && m_story_count[w.story] >= settings.story_cap)
          drop_kind = WT_EV_CAP_STORY;
        else if (winner != 2 && second_now >= settings.second_cap) drop_kind = WT_EV_CAP_SECOND;
        else drop = 0;
        if (winner == 1) begin
          if (source == 0) begin
            void'(m_firstq.pop_front());
            first_head_picked = 1;
          end else taken[source-1] = 1;
        end else if (winner == 2) begin
          m_replay_valid = 0;
          replay_picked = 1;
        end else if (further_from_queue) begin
          void'(m_furtherq.pop_front());
          further_head_picked = 1;
        end else begin
          void'(further_new.pop_front());
        end
        if (drop) begin
          m_log(drop_kind, w, c + 2);
        end else begin
          if (winner == 1 && issuing >= 0 && !m_hit(m_recs[issuing].o.story)) begin
            // the further order being sent is cut and replayed after the first order
            m_cut(issuing, WT_EV_CUT, c);
            m_replay_valid = 1;
            m_replay = m_recs[issuing].o;
            m_replay_id = m_recs[issuing].order_id;
          end
          m_start(w, winner, c);
          if (winner != 2) begin
            m_order_id = m_id_now + 1;
            if (m_story_count[w.story] < 255) m_story_count[w.story]++;
            second_now++;
          end
        end
        m_second_count = second_now;
      end else begin
        m_second_count = second_tick ? 0 : m_second_count;
      end
    end

    // stale heads and a stale replay leave without a pick
    if (!first_head_picked && m_firstq.size() != 0 && m_stale(m_firstq[0].story)) begin
      m_log(WT_EV_QUEUE_FULL, m_firstq[0], c);
      void'(m_firstq.pop_front());
    end
    if (!further_head_picked && m_furtherq.size() != 0 && m_stale(m_furtherq[0].story)) begin
      m_log(WT_EV_QUEUE_FULL, m_furtherq[0], c);
      void'(m_furtherq.pop_front());
    end
    if (!replay_picked && replay_stale_before) begin
      m_log(WT_EV_QUEUE_FULL, m_replay, c);
      m_replay_valid = 0;
    end

    // held first orders not picked go to the queue, created further orders after them
    for (int l = 0; l < 2; l++) begin
      if (m_held_first_valid[l] && !taken[l]) m_firstq.push_back(m_held_first[l]);
    end
    foreach (further_new[i]) m_furtherq.push_back(further_new[i]);
    if (m_replay_valid && m_hit(m_replay.story)) m_replay.retracted = 1;

    // port events of orders that start or end in this cycle
    foreach (m_recs[i]) begin
      if (m_recs[i].start == c) begin
        int delay;
        delay = delay_of(c, m_recs[i].o.stamp);
        m_log((delay == 0 && !m_recs[i].replay) ? WT_EV_ORDER : WT_EV_ORDER_LATE, m_recs[i].o, c,
              m_recs[i].replay);
      end
    end
    for (int i = m_recs.size() - 1; i >= 0; i--) begin
      if (m_recs[i].end_cycle == c) begin
        if (m_recs[i].ended) m_log(m_recs[i].end_kind, m_recs[i].o, c);
        m_recs.delete(i);
      end
    end

    // STATE UPDATES
    for (int l = 0; l < 2; l++) begin
      if (verdict[l].valid) begin
        if (verdict[l].fcs_bad) m_bad[verdict[l].story] = 1;
        m_open[l].valid = 0;
      end
    end
    for (int l = 0; l < 2; l++) begin
      if (story[l].valid) begin
        int n;
        n = story[l].story;
        m_story[n] = '{
            valid: 1,
            lane: story[l].lane,
            feed: story[l].feed,
            seq: story[l].seq,
            story_id: story[l].story_id,
            tod_frame: story[l].tod_frame,
            bank: story[l].ver.rules,
            tver: story[l].ver.tmpl,
            fired: 0
        };
        m_bad[n] = 0;
        m_story_count[n] = 0;
        m_open[l].valid = 1;
        m_open[l].story = n;
        m_open[l].done = '0;
        m_open[l].list.delete();
        m_open[l].extra = 0;
      end
    end
    // A verdict in its story's start cycle acts on the story that starts.
    for (int l = 0; l < 2; l++) begin
      if (verdict[l].valid && story[l].valid && verdict[l].story == story[l].story)
        m_open[l].valid = 0;
      if (verdict[l].valid && verdict[l].fcs_bad) m_bad[verdict[l].story] = 1;
    end
    if (story[1].valid) m_newest = story[1].story;
    else if (story[0].valid) m_newest = story[0].story;
    m_id_loaded = 1;
    m_base_seen = settings.order_id_base;
    m_kill_q = pin_sync || kill_set || (m_kill_q && !kill_clear);
    m_pin_history[1] = m_pin_history[0];
    m_pin_history[0] = kill_pin;
    m_exp_rearm = rearm_next;
    m_held_cycle = c;
    for (int l = 0; l < 2; l++) begin
      m_held_first_valid[l] = held_first_next_valid[l];
      m_held_first[l] = held_first_next[l];
      m_held_full[l] = held_full_next[l];
      m_held_vec_valid[l] = held_vec_next_valid[l];
      m_held_vec[l] = held_vec_next[l];
    end

    // table writes land one cycle after their record
    if (m_twr_pending) begin
      int a;
      a = m_twr_q.addr;
      case (m_twr_q.table_id)
        WT_TBL_RULE: begin
          if ((a & 3) == 0) m_map_tmpl[m_twr_rules_bank][a>>2] = m_twr_q.data[7:0];
          if ((a & 3) == 1) m_map_oneshot[m_twr_rules_bank][a>>2] = !m_twr_q.data[62];
        end
        WT_TBL_TDESC: m_desc[m_twr_tmpl_bank][a&255] = m_twr_q.data[31:0];
        WT_TBL_TDATA: begin
          for (int k = 0; k < 8; k++) begin
            m_tdata[m_twr_tmpl_bank][(a>>4)&255][(a&15)*8+k] = m_twr_q.data[63-8*k-:8];
          end
        end
        default: ;
      endcase
    end
    m_twr_pending = twr.valid && twr.addr < 16'd4096;
    m_twr_q = twr;
    m_twr_rules_bank = ~ver.rules;
    m_twr_tmpl_bank = ~ver.tmpl;
  endfunction


  // STALL CHECKS
  int stall_due[int];
  int stall_first_rule[int];
  bit stall_first_logged[int];
  int stall_orders_fired = 0;
  int stall_orders_done = 0;
  int stall_first_seen = 0;
  int stall_first_late = 0;

  // The first send of a story's first order: late exactly when its first beat was
  // accepted after the due cycle, with that delay.
  function automatic void stall_event(input wt_event_t e);
    int delay;
    if (model_on || !(e.kind == WT_EV_ORDER || e.kind == WT_EV_ORDER_LATE)) return;
    // every order and replay: delay from its due cycle to the acceptance of its first beat
    if (stall_due.exists(e.story)) begin
      delay = (int'(e.cycle) - stall_due[e.story]) & 16'hffff;
      if (int'(e.delay) != delay || (delay != 0 && e.kind != WT_EV_ORDER_LATE)) begin
        fail($sformatf("stalls: order %0d of story %0d accepted %0d cycles late logged as %s delay %0d",
                       e.rule, e.story, delay, e.kind.name(), e.delay));
      end
    end
    if (!stall_first_rule.exists(e.story) || stall_first_rule[e.story] != int'(e.rule)) return;
    if (stall_first_logged.exists(e.story)) return;
    stall_first_logged[e.story] = 1;
    stall_first_seen++;
    delay = (int'(e.cycle) - stall_due[e.story]) & 16'hffff;
    if (delay == 0 && e.kind != WT_EV_ORDER) fail("stalls: on-time first order flagged late");
    if (delay != 0 && (e.kind != WT_EV_ORDER_LATE || int'(e.delay) != delay)) begin
      fail($sformatf(
           "stalls: first order %0d cycles late logged as %s delay %0d",
           delay,
           e.kind.name(),
           e.delay
           ));
    end
    if (delay != 0) stall_first_late++;
  endfunction

  // CHECKER
  int debug_from = -1;
  int debug_to = -1;
  string dut_events[$];
  wt_event_t dut_log[$];
  int story_count_at[$];  // running story count when each record was read
  longint dut_counts[32];
  int port_beats = 0;
  int first_orders_on_time = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (m_error_beat_at < 0) begin
        m_error_beat_at = now + 1;
        m_beat[now+1]   = '{data: '0, keep: 8'hff, last: 1, user: 1, owner: 0};
      end
      if (event_out.valid) begin
        wt_event_t e;
        e = event_out.event_rec;
        dut_events.push_back(event_key(e.kind, e.story, e.rule, e.tmpl, e.delay, e.cycle));
        dut_log.push_back(e);
        story_count_at.push_back(story_counter);
        if ((e.kind == WT_EV_ORDER || e.kind == WT_EV_ORDER_LATE) && e.tod_fire != tod_value(
                e.cycle
            )) begin
          fail("tod_fire of an order event is not the ToD of its first beat");
        end
        stall_event(e);
      end
      for (int k = 0; k < 32; k++) dut_counts[k] += count[k];
      if (model_on) begin
        bit expect_valid;
        expect_valid = m_beat.exists(now);
        if (ord_tvalid !== expect_valid) begin
          fail($sformatf("tvalid %0b, model %0b", ord_tvalid, expect_valid));
        end else if (expect_valid) begin
          m_beat_t b;
          b = m_beat[now];
          port_beats++;
          if (ord_tdata !== b.data || ord_tkeep !== b.keep || ord_tlast !== b.last ||
              ord_tuser !== b.user) begin
            fail($sformatf(
                 "beat %h keep %h last %0b user %0b, model %h keep %h last %0b user %0b",
                 ord_tdata,
                 ord_tkeep,
                 ord_tlast,
                 ord_tuser,
                 b.data,
                 b.keep,
                 b.last,
                 b.user
                 ));
          end
        end
        for (int l = 0; l < 2; l++) begin
          if (decide[l].valid !== m_exp_decide_valid[l] ||
              (m_exp_decide_valid[l] && (int'(decide[l].story) != m_exp_decide_story[l] ||
                                         decide[l].close !== m_exp_decide_close[l]))) begin
            fail($sformatf(
                 "lane %0d decide %0b story %0d close %0b, model %0b story %0d close %0b",
                 l,
                 decide[l].valid,
                 decide[l].story,
                 decide[l].close,
                 m_exp_decide_valid[l],
                 m_exp_decide_story[l],
                 m_exp_decide_close[l]
                 ));
          end
        end
        if (rearm !== m_exp_rearm) fail($sformatf("rearm %h, model %h", rearm, m_exp_rearm));
        if (kill_active !== m_kill_q) fail("kill_active differs from the model");
        if (now >= debug_from && now <= debug_to) begin
          $display(
              "[%0d] dut v%0b l%0b u%0b k%h d%h | model v%0b | fire %0b/%0b verdict %0b/%0b kill %0b | recs %0d furtherq %0d firstq %0d replay %0b",
              now, ord_tvalid, ord_tlast, ord_tuser, ord_tkeep, ord_tdata, expect_valid,
              fire[0].valid, fire[1].valid, verdict[0].valid, verdict[1].valid, m_kill_q,
              m_recs.size(), m_furtherq.size(), m_firstq.size(), m_replay_valid);
          if (event_out.valid) $display("      dut event %s", dut_events[$]);
          foreach (m_recs[i]) begin
            $display("      rec s%0d r%0d start %0d end %0d cut %0b at %0d", m_recs[i].o.story,
                     m_recs[i].o.rule, m_recs[i].start, m_recs[i].natural_end, m_recs[i].ended,
                     m_recs[i].end_cycle);
          end
        end
        m_beat.delete(now);
        model_step(now);
      end
    end
  end

  // DUT events of one kind since the last clear, optionally of one story and delay
  function automatic int dut_event_count(input wt_event_e kind, input int story_number = -1,
                                         input int delay = -1);
    int n;
    n = 0;
    foreach (dut_log[i]) begin
      if (dut_log[i].kind == kind && (story_number < 0 || int'(dut_log[i].story) == story_number) &&
          (delay < 0 || int'(dut_log[i].delay) == delay)) begin
        n++;
      end
    end
    return n;
  endfunction

  // Large and often-called tasks stay out of line to keep the generated C++ small. They use the
  // testbench's own variables, which the simulator reports as impure for such a task.
  /*verilator lint_off IMPURE*/
  task automatic expect_events(input string what, input wt_event_e kind, input int n,
                               input int story_number = -1, input int delay = -1);
    /*verilator no_inline_task*/
    int seen;
    seen = dut_event_count(kind, story_number, delay);
    if (seen != n) fail($sformatf("%s: %0d %s events, expected %0d", what, seen, kind.name(), n));
  endtask

  // STIMULUS HELPERS
  int story_counter = 0;
  wt_tmpl_desc_t tb_desc[256];

  task automatic idle_inputs();
    fire = '0;
    story = '0;
    verdict = '0;
    twr = '0;
    kill_set = 0;
    kill_clear = 0;
    second_tick = 0;
  endtask

  task automatic tick();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic write_record(input wt_table_e table_id, input int addr, input logic [63:0] data);
    twr.valid = 1;
    twr.table_id = table_id;
    twr.addr = 16'(addr);
    twr.data = data;
    tick();
  endtask

  // Template t in the shadow version: byte 0 = rule marker, the rest random.
  task automatic load_template(input int t, input int length, input bit order_id_en,
                               input int oid_offset, input bit story_id_en, input int sid_offset,
                               input bit trigger_en, input int trig_offset);
    /*verilator no_inline_task*/
    wt_tmpl_desc_t desc;
    bit [7:0] bytes[128];
    desc.length = 8'(length);
    desc.order_id_en = order_id_en;
    desc.order_id_offset = 7'(oid_offset);
    desc.story_id_en = story_id_en;
    desc.story_id_offset = 7'(sid_offset);
    desc.trigger_en = trigger_en;
    desc.trigger_offset = 7'(trig_offset);
    write_record(WT_TBL_TDESC, t, 64'(desc));
    for (int b = 0; b < 128; b++) bytes[b] = 8'($urandom);
    bytes[0] = 8'(t);
    for (int w = 0; w < (length + 7) / 8; w++) begin
      logic [63:0] word;
      for (int k = 0; k < 8; k++) word[63-8*k-:8] = bytes[w*8+k];
      write_record(WT_TBL_TDATA, t * 16 + w, word);
    end
  endtask

  task automatic map_rule(input int rule, input int tmpl, input bit rearm_mode);
    write_record(WT_TBL_RULE, rule * 4, 64'(tmpl));
    write_record(WT_TBL_RULE, rule * 4 + 1, 64'(rearm_mode) << 62);
  endtask

  task automatic wait_idle_version(input bit version);
    /*verilator no_inline_task*/
    int guard;
    guard = 0;
    close_open_stories();
    while (busy.tmpl[version] || busy.rules[version]) begin
      tick();
      guard++;
      if (guard > 5000) begin
        fail("version never became free");
        return;
      end
    end
  endtask

  task automatic flip_versions();
    ver.tmpl  = ~ver.tmpl;
    ver.rules = ~ver.rules;
    tick();
  endtask

  // Every story gets a verdict before the next story of its lane starts.
  bit tb_open_valid[2];
  int tb_open_story[2];

  task automatic close_open_stories();
    /*verilator no_inline_task*/
    bit any;
    any = 0;
    for (int l = 0; l < 2; l++) begin
      if (tb_open_valid[l]) begin
        put_verdict(l, tb_open_story[l], 0);
        any = 1;
      end
    end
    if (any) tick();
  endtask

  task automatic start_story(input int lane, output int number);
    /*verilator no_inline_task*/
    if (tb_open_valid[lane] && !verdict[lane].valid) put_verdict(lane, tb_open_story[lane], 0);
    tb_open_valid[lane] = 1;
    tb_open_story[lane] = story_counter % 256;
    number = story_counter % 256;
    story_counter++;
    story[lane].valid = 1;
    story[lane].lane = 1'(lane);
    story[lane].story = 8'(number);
    story[lane].feed = 2'($urandom);
    story[lane].category = 6'($urandom);
    story[lane].seq = {$urandom, $urandom};
    story[lane].story_id = {$urandom, $urandom};
    story_index_of[story[lane].story_id] = story_counter;
    current_story_id[number] = story[lane].story_id;
    story_ids_of[number][story[lane].story_id] = 1;
    story[lane].hl_length = 9'd64;
    story[lane].ver = ver;
    story[lane].tod_frame = {$urandom, $urandom};
  endtask

  // Fire presented now for a trigger beat stamped now - (N - WT_LAT_ORD) - lateness, due in
  // WT_LAT_ORD + lateness cycles.
  task automatic put_fire(input int lane, input int number, input bit [255:0] rules,
                          input int lateness);
    /*verilator no_inline_task*/
    fire[lane].valid = 1;
    fire[lane].lane  = 1'(lane);
    fire[lane].story = 8'(number);
    fire[lane].stamp = 16'(now - FireLead - lateness);
    fire[lane].rules = rules;
    for (int r = 0; r < 256; r++) begin
      if (rules[r] && current_story_id.exists(number))
        fired_stamp[stamp_key(current_story_id[number], r)] = (now - FireLead - lateness) & 16'hffff;
    end
  endtask

  task automatic put_verdict(input int lane, input int number, input bit bad);
    /*verilator no_inline_task*/
    if (tb_open_valid[lane] && tb_open_story[lane] == number) tb_open_valid[lane] = 0;
    verdict[lane].valid = 1;
    verdict[lane].lane = 1'(lane);
    verdict[lane].story = 8'(number);
    verdict[lane].fcs_bad = bad;
  endtask

  task automatic reset_dut(input int hold);
    /*verilator no_inline_task*/
    tb_open_valid = '{0, 0};
    rst_n = 0;
    idle_inputs();
    repeat (hold) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic drain(input int cycles_max);
    /*verilator no_inline_task*/
    int quiet;
    quiet = 0;
    for (int i = 0; i < cycles_max && quiet < 40; i++) begin
      tick();
      quiet = (ord_tvalid || event_out.valid) ? 0 : quiet + 1;
    end
  endtask

  // Port watch: cycle of each order's first beat, by rule marker and story ID.
  int first_beat_cycle[string];
  bit in_packet = 0;
  always @(posedge clk) begin
    if (rst_n && ord_tvalid && ord_tready) begin
      if (!in_packet) begin
        first_beat_cycle[$sformatf("%0d", ord_tdata[7:0])] = now;
      end
      in_packet = !ord_tlast;
    end
    if (!rst_n) in_packet = 0;
  end

  // Setup used by most tests: rule r uses template r, lengths chosen per test.
  // oneshot_mode: 0 all re-arming, 1 all one-shot, 2 every third one-shot.
  // Directed tests keep byte 0, the rule marker, clear of patches.
  int patch_low = 8;
  task automatic setup_tables(input int lengths[$], input int oneshot_mode);
    /*verilator no_inline_task*/
    wait_idle_version(~ver.tmpl);
    foreach (lengths[t]) begin
      load_template(t, lengths[t], $urandom_range(0, 5) != 0, $urandom_range(patch_low, 127),
                    $urandom_range(0, 5) != 0, $urandom_range(patch_low, 127), $urandom_range(0, 5
                    ) != 0, $urandom_range(patch_low, 127));
      map_rule(t, t, (oneshot_mode == 1 || (oneshot_mode == 2 && t % 3 == 0)) ? 1'b0 : 1'b1);
    end
    tick();
    flip_versions();
  endtask

  // DIRECTED TESTS
  // Exact N: one first order per story, lengths 1 to 128 bytes.
  task automatic test_exact_n();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    lengths = {1, 8, 9, 16, 64, 100, 128, 127};
    setup_tables(lengths, 0);
    foreach (lengths[t]) begin
      start_story(t % 2, n);
      tick();
      put_fire(t % 2, n, 256'(1) << t, 0);
      tick();
      repeat (20) tick();
      if (first_beat_cycle.exists($sformatf("%0d", t))) begin
        first_orders_on_time++;
      end else begin
        fail($sformatf("order of template %0d never seen", t));
      end
    end
    // the due cycle is exactly stamp + 80: check against the port watch
    start_story(0, n);
    tick();
    put_fire(0, n, 256'(1) << 3, 0);
    begin
      int due;
      due = now + int'(WT_LAT_ORD);
      first_beat_cycle.delete("3");
      tick();
      repeat (10) tick();
      if (!first_beat_cycle.exists("3") || first_beat_cycle["3"] != due) begin
        fail("first order not at stamp + 80");
      end
    end
    drain(200);
  endtask

  // Further orders back to back, and a first order arriving late.
  task automatic test_further();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    lengths = {16, 24, 8, 128, 40};
    setup_tables(lengths, 0);
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h1d, 0);  // rules 0, 2, 3, 4
    tick();
    repeat (5) tick();
    put_fire(0, n, 256'h2, 0);  // later fire of the same story
    tick();
    repeat (10) tick();
    start_story(1, n);
    tick();
    put_fire(1, n, 256'h3, 2);  // fire two cycles late
    tick();
    drain(400);
    expect_events("late fire", WT_EV_ORDER_LATE, 1, n, 2);
    // a fire five cycles early waits for its due cycle
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h4, -5);
    first_beat_cycle.delete("2");
    begin
      int due;
      due = now + int'(WT_LAT_ORD) + 5;
      tick();
      drain(100);
      if (!first_beat_cycle.exists("2") || first_beat_cycle["2"] != due)
        fail("early fire not held to its due cycle");
    end
  endtask

  // DR-5: first orders colliding in the same cycle and 13 cycles apart.
  task automatic test_collisions();
    /*verilator no_inline_task*/
    int lengths[$];
    int a;
    int b;
    lengths = {128, 128, 64};
    setup_tables(lengths, 0);
    start_story(0, a);
    start_story(1, b);
    tick();
    put_fire(0, a, 256'h1, 0);
    put_fire(1, b, 256'h2, 0);
    tick();
    drain(200);
    expect_events("same-cycle collision", WT_EV_ORDER, 1, a, 0);
    expect_events("same-cycle collision", WT_EV_ORDER_LATE, 1, b, 16);
    start_story(0, a);
    start_story(1, b);
    tick();
    put_fire(0, a, 256'h1, 0);
    tick();
    repeat (12) tick();
    put_fire(1, b, 256'h4, 0);
    tick();
    drain(200);
    expect_events("collision 13 cycles apart", WT_EV_ORDER, 1, a, 0);
    expect_events("collision 13 cycles apart", WT_EV_ORDER_LATE, 1, b, 3);
  endtask

  // DR-4: stories every 18 cycles with two 128-byte orders, then every 10 cycles with
  // three; every order completes or is logged as dropped.
  task automatic test_overload();
    /*verilator no_inline_task*/
    int lengths[$];
    int stories[$];
    for (int t = 0; t < 6; t++) lengths.push_back(128);
    setup_tables(lengths, 0);
    for (int k = 0; k < 30; k++) begin
      int n;
      int lane;
      lane = k % 2;
      start_story(lane, n);
      stories.push_back(n);
      tick();
      put_fire(lane, n, 256'h3, 0);
      tick();
      repeat (16) tick();
    end
    drain(3000);
    foreach (stories[i]) begin
      for (int r = 0; r < 2; r++) begin
        bit done;
        done = m_completed.exists($sformatf("%0d.%0d", stories[i], r));
        if (!done && dut_event_count(WT_EV_QUEUE_FULL, stories[i]) == 0) begin
          fail($sformatf("DR-4: order %0d of story %0d neither completed nor dropped", r, stories[i]
               ));
        end
      end
    end
    if (dut_event_count(WT_EV_CUT) == 0) fail("DR-4: no further order was cut");
    for (int k = 0; k < 60; k++) begin
      int n;
      int lane;
      lane = k % 2;
      start_story(lane, n);
      tick();
      put_fire(lane, n, 256'h7 << (k % 3), 0);
      tick();
      repeat (8) tick();
    end
    drain(3000);
  endtask

  // A due first order cuts a further order once. The replay is never cut again: a first
  // order due while it is being sent waits and is late.
  task automatic test_replay_cut();
    /*verilator no_inline_task*/
    int lengths[$];
    int a;
    int b;
    int c;
    lengths = {16, 128, 16, 16};
    setup_tables(lengths, 0);
    start_story(0, a);
    start_story(1, b);
    tick();
    put_fire(0, a, 256'h3, 0);  // first order 0 (2 beats), further order 1 (16 beats)
    tick();
    repeat (5) tick();
    put_fire(1, b, 256'h4, 0);  // cuts order 1
    tick();
    start_story(0, c);
    repeat (4) tick();
    put_fire(0, c, 256'h8, 0);  // due while the replay is being sent
    tick();
    drain(400);
    expect_events("replay cut", WT_EV_CUT, 1, a);
    expect_events("replay cut", WT_EV_ORDER, 1, a, 0);
    expect_events("replay cut", WT_EV_ORDER_LATE, 1, a, 2);  // further order behind the first
    expect_events("replay cut", WT_EV_ORDER_LATE, 2, a);  // and its replay
    expect_events("replay cut", WT_EV_ORDER, 1, b, 0);
    expect_events("replay cut", WT_EV_ORDER_LATE, 1, c, 13);  // waits for the whole replay
    if (!m_completed.exists($sformatf("%0d.1", a))) fail("replayed order never completed");
  endtask

  // DR-6 order side: bad FCS before the first beat, mid-order, with the last beat
  // presented, and after the order; then a later copy fires again.
  task automatic test_fcs();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    lengths = {64, 64, 64};
    setup_tables(lengths, 1);
    begin
      int s1;
      int s2;
      int s3;
      int s4;
      int s5;
      // before the first beat
      start_story(0, s1);
      tick();
      put_verdict(0, s1, 1);
      put_fire(0, s1, 256'h3, 0);
      tick();
      repeat (20) tick();
      // mid-order
      start_story(0, s2);
      tick();
      put_fire(0, s2, 256'h3, 0);
      tick();
      repeat (6) tick();
      put_verdict(0, s2, 1);
      tick();
      repeat (30) tick();
      // verdict in the cycle the last beat is presented: order 0 is 8 beats from due
      start_story(1, s3);
      tick();
      put_fire(1, s3, 256'h1, 0);
      tick();
      repeat (int'(WT_LAT_ORD) - 1 + 7) tick();
      put_verdict(1, s3, 1);
      tick();
      repeat (30) tick();
      // after the order, with a further order still on the stream
      start_story(1, s4);
      tick();
      put_fire(1, s4, 256'h5, 0);
      tick();
      repeat (14) tick();
      put_verdict(1, s4, 1);
      tick();
      repeat (20) tick();
      // the good copy fires again: rules 0 and 1 were re-armed
      start_story(0, s5);
      tick();
      put_fire(0, s5, 256'h3, 0);
      tick();
      repeat (20) tick();
      put_verdict(0, s5, 0);
      tick();
      drain(300);
      expect_close(s1, 0, "bad FCS before the first beat");
      expect_close(s2, 0, "bad FCS mid-order");
      expect_close(s3, 1, "bad FCS with the last beat presented");
      expect_close(s4, 1, "bad FCS after the order");
      expect_close(s5, 1, "good FCS after a complete order");
      expect_events("bad FCS before the first beat", WT_EV_RETRACTED, 2, s1);
      expect_events("bad FCS before the first beat", WT_EV_ORDER, 0, s1);
      expect_events("bad FCS mid-order", WT_EV_RETRACTED, 2, s2);
      expect_events("bad FCS with the last beat presented", WT_EV_UNRETRACTABLE, 1, s3);
      expect_events("bad FCS with the last beat presented", WT_EV_RETRACTED, 0, s3);
      expect_events("bad FCS after the order", WT_EV_UNRETRACTABLE, 1, s4);
      expect_events("bad FCS after the order", WT_EV_RETRACTED, 1, s4);
      // the further order follows the first order and is late
      expect_events("good copy", WT_EV_ORDER, 1, s5);
      expect_events("good copy", WT_EV_ORDER_LATE, 1, s5);
    end
  endtask

  // Re-arm cycle after a bad verdict in cycle v. A fire record reaching this port in cycle
  // x + 2 still finds the rule disarmed and one in x + 3 finds it armed, where x is v for orders
  // that exist at v and the taking cycle r for a fire that reaches the port at v or later.
  task automatic test_rearm_cycle();
    /*verilator no_inline_task*/
    int lengths[$];
    int offsets[$];
    for (int t = 0; t < 12; t++) lengths.push_back(64);
    setup_tables(lengths, 1);
    offsets = {-6, -2, -1, 0, 1, 6};  // port cycle of the fire minus v
    foreach (offsets[i]) begin
      int number;
      int low;
      int fire_at;
      int verdict_at;
      int taken_at;
      int x;
      string what;
      low = 2 * i;
      rearm_port_cycle.delete();
      start_story(0, number);
      tick();
      verdict_at = now + 6;
      fire_at = verdict_at + offsets[i];
      taken_at = fire_at + 1;
      x = (taken_at > verdict_at) ? taken_at : verdict_at;
      while (now <= verdict_at || now <= fire_at) begin
        if (now == fire_at) put_fire(0, number, 256'h3 << low, 0);
        if (now == verdict_at) put_verdict(0, number, 1);
        tick();
      end
      repeat (12) tick();

      what = $sformatf("re-arm cycle, fire at v + (%0d)", offsets[i]);
      for (int rule = low; rule < low + 2; rule++) begin
        if (armed_at_port(rule, x + 2))
          fail($sformatf("%s: rule %0d re-armed for a fire at x + 2 (x = %0d)", what, rule, x));
        if (!armed_at_port(rule, x + 3))
          fail($sformatf("%s: rule %0d not re-armed for a fire at x + 3 (x = %0d)", what, rule, x));
        if (taken_at > verdict_at && dut_events_at(WT_EV_RETRACTED, number, rule, taken_at) != 1)
          fail($sformatf("%s: rule %0d not logged as RETRACTED in cycle r", what, rule));
      end
    end
  endtask

  // decide answers seen, by story
  int decide_close[int];
  always @(posedge clk) begin
    for (int l = 0; l < 2; l++)
    if (rst_n && decide[l].valid) decide_close[decide[l].story] = decide[l].close;
  end

  task automatic expect_close(input int number, input int close, input string what);
    /*verilator no_inline_task*/
    if (!decide_close.exists(number)) fail({what, ": no decide"});
    else if (decide_close[number] != close)
      fail($sformatf("%s: decide close %0d, expected %0d", what, decide_close[number], close));
  endtask

  // The verdict of the story 16 numbers on leaves the queued orders of the old story alone.
  task automatic test_slot_reuse();
    /*verilator no_inline_task*/
    int lengths[$];
    int first_story;
    int n;
    for (int t = 0; t < 12; t++) lengths.push_back(128);
    setup_tables(lengths, 0);
    while (story_counter % 16 != 0) story_counter++;
    start_story(0, first_story);
    tick();
    put_fire(0, first_story, 256'hfff, 0);
    tick();
    put_verdict(0, first_story, 0);
    tick();
    for (int k = 0; k < 16; k++) begin
      start_story(1, n);
      tick();
      if (k < 15) begin
        put_verdict(1, n, 0);
        tick();
      end
    end
    if (n % 16 != first_story % 16) fail("slot reuse test did not reuse the slot");
    put_fire(1, n, 256'h1, 0);
    tick();
    put_verdict(1, n, 1);
    tick();
    drain(3000);
    for (int r = 1; r < 12; r++) begin
      if (!m_completed.exists($sformatf("%0d.%0d", first_story, r))) begin
        fail($sformatf("order of rule %0d of the old story did not complete", r));
      end
    end
  endtask

  // Kill from the pin and from the register: the stream closes within 4 cycles.
  task automatic test_kill();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    int pin_at;
    int last_user_at;
    lengths = {128, 128};
    setup_tables(lengths, 0);
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h3, 0);
    tick();
    repeat (8) tick();
    kill_pin = 1;
    pin_at = now;
    last_user_at = -1;
    for (int i = 0; i < 10; i++) begin
      tick();
      if (ord_tvalid && ord_tlast && ord_tuser && last_user_at < 0) last_user_at = now;
      if (ord_tvalid && now > pin_at + 4) fail("order beat more than 4 cycles after the kill pin");
    end
    if (last_user_at < 0 || last_user_at > pin_at + 4)
      fail("no cut beat within 4 cycles of the kill pin");
    // orders while killed are logged, not sent
    start_story(1, n);
    tick();
    put_fire(1, n, 256'h1, 0);
    tick();
    repeat (10) tick();
    kill_pin = 0;
    repeat (4) tick();
    if (!kill_active) fail("kill not sticky after the pin fell");
    kill_clear = 1;
    tick();
    tick();
    if (kill_active) fail("kill_clear did not clear the kill");
    // register kill in mid-order
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h1, 0);
    tick();
    repeat (6) tick();
    kill_set = 1;
    pin_at   = now;
    tick();
    for (int i = 0; i < 6; i++) begin
      if (ord_tvalid && now > pin_at + 4) fail("order beat more than 4 cycles after kill_set");
      tick();
    end
    kill_clear = 1;
    tick();
    drain(200);
  endtask

  // Caps: two orders a story, one order a second window.
  task automatic test_caps();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    lengths = {8, 8, 8, 8};
    setup_tables(lengths, 0);
    settings.story_cap = 2;
    start_story(0, n);
    tick();
    put_fire(0, n, 256'hf, 0);
    tick();
    drain(100);
    expect_events("story cap 2", WT_EV_CAP_STORY, 2, n);
    expect_events("story cap 2", WT_EV_ORDER, 1, n);
    expect_events("story cap 2", WT_EV_ORDER_LATE, 1, n, 1);
    settings.story_cap = 0;
    start_story(1, n);
    tick();
    put_fire(1, n, 256'h1, 0);
    tick();
    drain(100);
    expect_events("story cap 0", WT_EV_CAP_STORY, 1, n);
    settings.story_cap = 8'hff;
    settings.second_cap = 3;
    second_tick = 1;
    tick();
    start_story(0, n);
    tick();
    put_fire(0, n, 256'hf, 0);
    tick();
    repeat (10) tick();
    second_tick = 1;
    start_story(1, n);
    tick();
    put_fire(1, n, 256'h3, 0);
    tick();
    drain(100);
    expect_events("second cap", WT_EV_CAP_SECOND, 1);
    if (dut_event_count(WT_EV_ORDER) + dut_event_count(WT_EV_ORDER_LATE) != 3 + 2 + 2)
      fail("second cap: orders started differ from 7");
    settings.second_cap = 16'hffff;
  endtask

  // DR-9: line reset in mid-order, then the error beat before the next order.
  task automatic test_reset_mid_order();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    lengths = {128};
    setup_tables(lengths, 0);
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h1, 0);
    tick();
    repeat (8) tick();
    reset_dut(2);
    // first cycle after reset: a story start and a template write together
    ver = '0;
    start_story(0, n);
    tick();
    if (!(ord_tvalid && ord_tlast && ord_tuser && ord_tkeep == 8'hff && ord_tdata == '0)) begin
      fail("no error beat right after the line reset");
    end
    setup_tables(lengths, 0);
    start_story(1, n);
    tick();
    put_fire(1, n, 256'h1, 0);
    tick();
    drain(200);
  endtask

  // Line reset, then only the descriptor of template 7 and a rule on it: the order reads the
  // cleared template, 16 beats of zeros.
  task automatic test_template_clear();
    /*verilator no_inline_task*/
    wt_tmpl_desc_t desc;
    int n;
    int beats;
    int nonzero;
    bit done;
    reset_dut(2);
    ver = '0;
    tick();
    wait_idle_version(~ver.tmpl);
    desc = '0;
    desc.length = 8'd128;
    write_record(WT_TBL_TDESC, 7, 64'(desc));
    map_rule(0, 7, 1'b1);
    tick();
    flip_versions();
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h1, 0);
    beats = 0;
    nonzero = 0;
    done = 0;
    for (int i = 0; i < 200 && !done; i++) begin
      tick();
      if (ord_tvalid && ord_tready) begin
        beats++;
        if (ord_tdata != '0) nonzero++;
        done = ord_tlast;
      end
    end
    if (beats != 16 || nonzero != 0)
      fail($sformatf("template after a line reset: %0d beats, %0d not zero", beats, nonzero));
    drain(200);
  endtask

  // RANDOM TRAFFIC
  typedef struct {
    bit active;
    int number;
    int fires_left;
    int verdict_in;
    int old_number;
    int old_window;
  } lane_state_t;

  task automatic random_traffic(input int n_cycles, input int rate, input bit with_reset);
    /*verilator no_inline_task*/
    lane_state_t lanes[2];
    int reset_at;
    int lengths[$];
    for (int t = 0; t < 16; t++) lengths.push_back($urandom_range(1, 128));
    patch_low = 0;
    setup_tables(lengths, 2);
    patch_low = 8;
    lanes[0] = '{default: 0};
    lanes[1] = '{default: 0};
    reset_at = with_reset ? $urandom_range(n_cycles / 4, n_cycles / 2) : -1;
    settings.story_cap = 8'($urandom_range(2, 6));
    for (int i = 0; i < n_cycles; i++) begin
      if (i == reset_at) begin
        compare_at_reset();
        reset_dut($urandom_range(1, 3));
        ver = '0;
        lanes[0] = '{default: 0};
        lanes[1] = '{default: 0};
        setup_tables(lengths, 2);
        continue;
      end
      for (int l = 0; l < 2; l++) begin
        bit fired_now;
        fired_now = 0;
        // a fire after the story's verdict, as when the frame ends before its releases
        if (lanes[l].old_window > 0) begin
          lanes[l].old_window--;
          if ($urandom_range(0, 15) == 0) begin
            put_fire(l, lanes[l].old_number, 256'(1) << $urandom_range(0, 15), 0);
            lanes[l].old_window = 0;
            fired_now = 1;
          end
        end
        if (!lanes[l].active) begin
          if ($urandom_range(0, rate) == 0) begin
            int n;
            start_story(l, n);
            lanes[l].active = 1;
            lanes[l].number = n;
            lanes[l].fires_left = $urandom_range(0, 3);
            lanes[l].verdict_in = $urandom_range(2, 60);
          end
        end else begin
          if (!fired_now && lanes[l].fires_left > 0 && $urandom_range(0, 3) == 0) begin
            bit [255:0] rules;
            rules = '0;
            for (int k = $urandom_range(1, 3); k > 0; k--) rules[$urandom_range(0, 15)] = 1;
            put_fire(l, lanes[l].number, rules, ($urandom_range(0, 9) == 0) ? $urandom_range(0, 8
                     ) - 4 : 0);
            lanes[l].fires_left--;
          end
          lanes[l].verdict_in--;
          if (lanes[l].verdict_in == 0) begin
            put_verdict(l, lanes[l].number, $urandom_range(0, 4) == 0);
            lanes[l].active = 0;
            lanes[l].old_number = lanes[l].number;
            lanes[l].old_window = 20;
          end
        end
      end
      if ($urandom_range(0, 2000) == 0) kill_set = 1;
      if (kill_active && $urandom_range(0, 30) == 0) kill_clear = 1;
      if ($urandom_range(0, 700) == 0) second_tick = 1;
      if ($urandom_range(0, 3000) == 0) settings.order_id_base = {$urandom, $urandom};
      tick();
    end
    kill_clear = 1;
    tick();
    drain(4000);
    // Restore the default cap, because the cap drawn above depends on the simulator's random
    // sequence and the directed tests after this one send up to four orders to one story.
    settings.story_cap = 8'hff;
  endtask

  // TREADY STALLS
  // Without the cycle model: every beat accepted once and in order, data held while
  // stalled, and first orders delayed by a stall flagged late with the right delay.
  task automatic test_stalls();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    lengths  = {40, 128, 16, 8};
    model_on = 0;
    stall_orders_fired = 0;
    stall_orders_done = 0;
    stall_first_seen = 0;
    stall_first_late = 0;
    stall_due.delete();
    stall_first_rule.delete();
    stall_first_logged.delete();
    setup_tables(lengths, 0);
    for (int k = 0; k < 12; k++) begin
      bit [255:0] rules;
      rules = (k % 3 == 0) ? 256'h5 : 256'h1 << (k % 4);
      start_story(k % 2, n);
      tick();
      put_fire(k % 2, n, rules, 0);
      stall_due[n] = now + int'(WT_LAT_ORD);
      stall_first_rule[n] = lowest(rules);
      stall_orders_fired += $countones(rules);
      tick();
      repeat ($urandom_range(
          5, 40
      )) begin
        ord_tready = ($urandom_range(0, 2) != 0);
        tick();
      end
    end
    repeat (400) begin
      ord_tready = ($urandom_range(0, 3) != 0);
      tick();
    end
    ord_tready = 1;
    drain(500);
    if (stall_orders_done != stall_orders_fired) begin
      fail($sformatf(
           "stalls: %0d orders completed, %0d fired", stall_orders_done, stall_orders_fired));
    end
    if (stall_first_seen != 12)
      fail($sformatf("stalls: %0d first orders logged", stall_first_seen));
    if (stall_first_late == 0) fail("stalls: no first order was delayed, the test does not bite");
  endtask

  // beats held under tready low, and late flags of first orders
  logic [63:0] held_data;
  bit held_valid = 0;
  always @(posedge clk) begin
    if (rst_n && !model_on) begin
      if (held_valid && (!ord_tvalid || ord_tdata !== held_data))
        fail("beat changed under tready low");
      held_valid = ord_tvalid && !ord_tready;
      held_data  = ord_tdata;
      if (ord_tvalid && ord_tready && ord_tlast && !ord_tuser) stall_orders_done++;
    end else begin
      held_valid = 0;
    end
  end

  // Trigger stamp and story ID of each fired (story number, rule), for the record checks
  int fired_stamp[string];
  int story_index_of[longint];  // story ID -> running story count at its start
  bit story_ids_of[int][longint];  // story number -> story IDs it has carried

  function automatic bit story_id_of_event_ok(input wt_event_t e);
    return story_ids_of.exists(e.story) && story_ids_of[e.story].exists(e.story_id);
  endfunction

  longint current_story_id[int];  // story number -> story ID of its latest story

  function automatic string order_key(input int number, input int rule);
    return $sformatf("%0d.%0d", number, rule);
  endfunction

  function automatic string stamp_key(input longint story_id, input int rule);
    return $sformatf("%0h.%0d", story_id, rule);
  endfunction

  // Every order record carries delay = cycle - (stamp + 80), 0 when the record comes first.
  function automatic void check_delays(input string what);
    foreach (dut_log[i]) begin
      int expected;
      int difference;
      string key;
      if (dut_log[i].kind > WT_EV_UNRETRACTABLE) continue;
      key = stamp_key(dut_log[i].story_id, dut_log[i].rule);
      if (!fired_stamp.exists(key)) continue;
      difference = (int'(dut_log[i].cycle) - fired_stamp[key] - N) & 16'hffff;
      expected = (difference >= 16'h8000) ? 0 : difference;
      if (int'(dut_log[i].delay) != expected) begin
        fail($sformatf("%s: %s of story %0d rule %0d at cycle %0d has delay %0d, expected %0d",
                       what, dut_log[i].kind.name(), dut_log[i].story, dut_log[i].rule,
                       dut_log[i].cycle, dut_log[i].delay, expected));
      end
      if (dut_log[i].kind != WT_EV_ORDER && dut_log[i].kind != WT_EV_ORDER_LATE &&
          dut_log[i].tod_fire != '0) begin
        fail($sformatf("%s: %s carries a fire stamp", what, dut_log[i].kind.name()));
      end
    end
  endfunction

  function automatic int dut_events_at(input wt_event_e kind, input int number, input int rule,
                                       input int at_cycle);
    int n;
    n = 0;
    foreach (dut_log[i]) begin
      if (dut_log[i].kind == kind && int'(dut_log[i].story) == number &&
          int'(dut_log[i].rule) == rule && int'(dut_log[i].cycle) == (at_cycle & 16'hffff)) n++;
    end
    return n;
  endfunction

  // A further order on a free stream leaves in its due cycle, and the further orders of one
  // fire follow back to back in rule order.
  task automatic test_further_on_time();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    int due;
    lengths = {8, 8, 8, 8, 8};
    setup_tables(lengths, 0);
    start_story(0, n);
    tick();
    put_fire(0, n, 256'h1, 0);
    tick();
    repeat (20) tick();
    first_beat_cycle.delete();
    put_fire(0, n, 256'h1c, 0);  // further orders 2, 3 and 4
    due = now + int'(WT_LAT_ORD);
    tick();
    drain(100);
    for (int r = 2; r <= 4; r++) begin
      string key;
      key = $sformatf("%0d", r);
      if (!first_beat_cycle.exists(key) || first_beat_cycle[key] != due + r - 2) begin
        fail($sformatf("further order %0d not in cycle %0d", r, due + r - 2));
      end
    end
    // the three further orders share one due cycle, so the second and third are late
    expect_events("further on time", WT_EV_ORDER, 2, n, 0);
    expect_events("further on time", WT_EV_ORDER_LATE, 1, n, 1);
    expect_events("further on time", WT_EV_ORDER_LATE, 1, n, 2);
  endtask

  // Record delays and stamps: CUT, QUEUE_FULL, RETRACTED and UNRETRACTABLE carry the cycle
  // and delay the specification gives.
  task automatic test_record_stamps();
    /*verilator no_inline_task*/
    int lengths[$];
    int a;
    int b;
    int v;
    int r;
    for (int t = 0; t < 40; t++) lengths.push_back(128);
    lengths[1] = 8;
    setup_tables(lengths, 0);
    // a long fire: further orders created after their due cycle, some finding the queue full
    start_story(0, a);
    tick();
    put_fire(0, a, {216'h0, 40'hff_ffff_fffd}, 0);  // rule 0 first, rules 2 to 39 further
    tick();
    repeat (20) tick();
    // a first order cuts the first further order of story a
    start_story(1, b);
    tick();
    put_fire(1, b, 256'h2, 0);
    tick();
    repeat (30) tick();
    // bad verdict with the first order of b complete: UNRETRACTABLE in cycle v
    put_verdict(1, b, 1);
    v = now;
    tick();
    repeat (3) tick();
    // a later fire of b: RETRACTED in its arrival cycle
    put_fire(1, b, 256'h8, 0);
    r = now + 1;  // taken from the port register
    tick();
    // bad verdict for a: its queued orders are dropped when picked
    repeat (20) tick();
    put_verdict(0, a, 1);
    tick();
    drain(3000);
    if (dut_event_count(WT_EV_QUEUE_FULL, a) == 0) fail("record stamps: no QUEUE_FULL record");
    if (dut_event_count(WT_EV_CUT, a) != 1) fail("record stamps: no single CUT record");
    if (dut_events_at(WT_EV_UNRETRACTABLE, b, 1, v) != 1)
      fail("record stamps: UNRETRACTABLE not in the verdict cycle");
    if (dut_events_at(WT_EV_RETRACTED, b, 3, r) != 1)
      fail("record stamps: RETRACTED of a later fire not in its arrival cycle");
    if (dut_event_count(WT_EV_RETRACTED, a) == 0) fail("record stamps: no RETRACTED record of a");
    foreach (dut_log[i]) begin
      if (dut_log[i].kind inside {WT_EV_CUT, WT_EV_QUEUE_FULL, WT_EV_RETRACTED} &&
          dut_log[i].delay != 0) begin
        return;
      end
    end
    fail("record stamps: no record with a delay above zero");
  endtask

  // Both lanes create a further order in one cycle with one queue entry free: lane A's is
  // created and lane B's is logged as QUEUE_FULL. The stream is held by ord_tready.
  task automatic test_both_lanes();
    /*verilator no_inline_task*/
    int lengths[$];
    int s0;
    int a;
    int b;
    int created;
    for (int t = 0; t < 26; t++) lengths.push_back(128);
    model_on = 0;
    setup_tables(lengths, 0);
    ord_tready = 0;
    start_story(0, s0);
    tick();
    put_fire(0, s0, {232'h0, 24'hff_ffff}, 0);  // first order and 23 further orders
    tick();
    repeat (30) tick();
    start_story(0, a);
    start_story(1, b);
    tick();
    put_fire(0, a, 256'h1 << 24 | 256'h1 << 25, 0);
    put_fire(1, b, 256'h1 << 24 | 256'h1 << 25, 0);
    created = now + 2;
    tick();
    repeat (5) tick();
    ord_tready = 1;
    drain(3000);
    if (dut_events_at(WT_EV_QUEUE_FULL, b, 25, created) != 1)
      fail("both lanes: lane B's further order not logged as QUEUE_FULL in its creation cycle");
    if (dut_event_count(WT_EV_QUEUE_FULL, a) != 0) fail("both lanes: lane A's order dropped");
    if (dut_event_count(WT_EV_ORDER_LATE, a) != 2) fail("both lanes: lane A's orders not sent");
    model_on = 1;
  endtask

  // Sustained first orders closer than one order length: every further order leaves or is
  // dropped with a record before its story is 256 stories old, none is cut twice, and the
  // cycle model checks that first orders on a free stream stay exact.
  task automatic test_sustained();
    /*verilator no_inline_task*/
    int lengths[$];
    int stories[$];
    longint ids[$];
    lengths = {128, 128};
    setup_tables(lengths, 0);
    // every 18 cycles each further order is cut once, every 9 cycles first orders saturate
    for (int k = 0; k < 320; k++) begin
      int n;
      start_story(k % 2, n);
      stories.push_back(n);
      ids.push_back(story[k%2].story_id);
      tick();
      put_fire(k % 2, n, 256'h3, 0);
      tick();
      repeat ((k < 120) ? 16 : 7) tick();
    end
    drain(4000);
    foreach (ids[i]) begin
      int cuts;
      int ends;
      cuts = 0;
      ends = 0;
      foreach (dut_log[j]) begin
        if (dut_log[j].story_id != ids[i] || dut_log[j].rule != 1) continue;
        if (dut_log[j].kind == WT_EV_CUT) cuts++;
        if (dut_log[j].kind inside {WT_EV_QUEUE_FULL, WT_EV_RETRACTED, WT_EV_KILLED,
                                    WT_EV_CAP_STORY, WT_EV_CAP_SECOND}) begin
          ends++;
          if (story_count_at[j] - story_index_of[ids[i]] >= 256)
            fail($sformatf("sustained: further order of story %0d dropped too late", i));
        end
      end
      if (cuts > 1) fail($sformatf("sustained: further order of story %0d cut %0d times", i, cuts));
      if (m_completed_id.exists(ids[i])) begin
        if (completed_story_count[ids[i]] - story_index_of[ids[i]] >= 256)
          fail($sformatf("sustained: further order of story %0d sent too late", i));
        ends++;
      end
      if (ends != 1) fail($sformatf("sustained: further order of story %0d ended %0d times", i, ends));
    end
    if (dut_event_count(WT_EV_CUT) == 0) fail("sustained: no further order was cut");
    if (dut_event_count(WT_EV_QUEUE_FULL) == 0) fail("sustained: no order was dropped");
  endtask

  // Story age: 16-byte headlines on both lanes during a long ord_tready stall. The queued
  // orders of an old story are dropped before its number comes round again, so the new
  // story with that number keeps its own cap count and verdict.
  task automatic test_story_age();
    /*verilator no_inline_task*/
    int lengths[$];
    int x;
    int y;
    longint x_id;
    longint y_id;
    int y_started;
    lengths = {128, 128, 128, 8, 8, 8};
    model_on = 0;
    setup_tables(lengths, 0);
    settings.story_cap = 2;
    start_story(0, x);
    x_id = story[0].story_id;
    tick();
    put_fire(0, x, 256'h7, 0);  // first order 0, further orders 1 and 2
    tick();
    repeat (4) tick();
    ord_tready = 0;
    for (int k = 0; k < 255; k++) begin
      int n;
      start_story(k % 2, n);
      tick();
      put_fire(k % 2, n, 256'h8, 0);
      tick();
      repeat (2) tick();
    end
    start_story(1, y);
    y_id = story[1].story_id;
    if (y != x) fail("story age: the number did not come round");
    tick();
    repeat (4) tick();
    ord_tready = 1;
    repeat (200) tick();
    put_fire(1, y, 256'h30, 0);  // two orders, both within the cap
    tick();
    repeat (40) tick();
    put_verdict(1, y, 1);
    tick();
    drain(4000);
    foreach (dut_log[i]) begin
      if (dut_log[i].story_id == x_id && dut_log[i].rule inside {1, 2} &&
          dut_log[i].kind != WT_EV_QUEUE_FULL) begin
        fail($sformatf("story age: old story's order %0d logged as %s", dut_log[i].rule,
                       dut_log[i].kind.name()));
      end
      if (dut_log[i].story_id == y_id && dut_log[i].kind == WT_EV_CAP_STORY)
        fail("story age: new story capped by the old story's orders");
      if (story_id_of_event_ok(dut_log[i]) == 0)
        fail($sformatf("story age: %s record with story %0d and a foreign story ID",
                       dut_log[i].kind.name(), dut_log[i].story));
    end
    for (int r = 1; r <= 2; r++) begin
      int drops;
      drops = 0;
      foreach (dut_log[i]) begin
        if (dut_log[i].story_id == x_id && dut_log[i].rule == r &&
            dut_log[i].kind == WT_EV_QUEUE_FULL) drops++;
      end
      if (drops != 1) fail($sformatf("story age: old order %0d dropped %0d times", r, drops));
    end
    y_started = 0;
    foreach (dut_log[i]) begin
      if (dut_log[i].story_id == y_id && dut_log[i].kind inside {WT_EV_ORDER, WT_EV_ORDER_LATE})
        y_started++;
    end
    if (y_started != 2) begin
      fail("story age: the new story's orders did not both start");
      foreach (dut_log[i]) begin
        if (dut_log[i].story == y && (dut_log[i].story_id == y_id || dut_log[i].story_id == x_id))
          $display("  %s story %0d rule %0d cycle %0d delay %0d %s", dut_log[i].kind.name(),
                   dut_log[i].story, dut_log[i].rule, dut_log[i].cycle, dut_log[i].delay,
                   (dut_log[i].story_id == y_id) ? "new" : "old");
      end
      $display("  events dropped %0d", dut_counts[WT_CNT_EVENTS_DROPPED]);
    end
    settings.story_cap = 8'hff;
    model_on = 1;
  endtask

  // A verdict in its story's start cycle, as for a frame that ends in its header beat. A bad
  // one retracts the orders of the story's later fire and re-arms its one-shot rule. Either
  // frees the story's table versions WT_ORD_HOLD + 1 cycles after the verdict.
  task automatic test_start_verdict();
    /*verilator no_inline_task*/
    int lengths[$];
    int n;
    int v;
    longint id;
    int sent;
    int retracted;
    bit wrong;
    lengths = {8, 8, 8};
    setup_tables(lengths, 2);  // rule 0 one-shot, rules 1 and 2 re-arming
    close_open_stories();
    rearm_port_cycle.delete();
    // bad verdict in the start cycle
    start_story(0, n);
    id = story[0].story_id;
    put_verdict(0, n, 1);
    v = now;
    tick();
    repeat (5) tick();
    put_fire(0, n, 256'h3, 0);
    tick();
    drain(300);
    while (now <= v + int'(wt_ord_pkg::WT_ORD_HOLD) + 1) tick();
    sent = 0;
    retracted = 0;
    foreach (dut_log[i]) begin
      if (dut_log[i].story_id == id) begin
        if (dut_log[i].kind inside {WT_EV_ORDER, WT_EV_ORDER_LATE}) sent++;
        if (dut_log[i].kind == WT_EV_RETRACTED) retracted++;
      end
    end
    if (sent != 0 || retracted != 2)
      fail($sformatf("bad verdict in the start cycle: %0d orders sent, %0d retracted", sent,
                     retracted));
    if (!rearm_port_cycle.exists(0)) fail("bad verdict in the start cycle: rule 0 not re-armed");
    expect_close(n, 0, "bad verdict in the start cycle");
    if (busy.tmpl[ver.tmpl] || busy.rules[ver.rules])
      fail("bad verdict in the start cycle: versions still in use after the orders");
    // good verdict in the start cycle, no fire: in use through cycle v + WT_ORD_HOLD + 1
    start_story(1, n);
    put_verdict(1, n, 0);
    v = now;
    tick();
    wrong = 0;
    while (now <= v + int'(wt_ord_pkg::WT_ORD_HOLD) + 8) begin
      bit expected;
      expected = now <= v + int'(wt_ord_pkg::WT_ORD_HOLD) + 1;
      if (!wrong && (busy.tmpl[ver.tmpl] != expected || busy.rules[ver.rules] != expected)) begin
        fail($sformatf("good verdict in the start cycle: busy %0b/%0b at v + %0d", busy.tmpl[
                       ver.tmpl], busy.rules[ver.rules], now - v));
        wrong = 1;
      end
      tick();
    end
    // good verdict in the start cycle with two orders: free once they are sent
    start_story(0, n);
    id = story[0].story_id;
    put_verdict(0, n, 0);
    v = now;
    tick();
    repeat (5) tick();
    put_fire(0, n, 256'h6, 0);
    tick();
    drain(300);
    while (now <= v + int'(wt_ord_pkg::WT_ORD_HOLD) + 1) tick();
    sent = 0;
    foreach (dut_log[i]) begin
      if (dut_log[i].story_id == id && dut_log[i].kind inside {WT_EV_ORDER, WT_EV_ORDER_LATE})
        sent++;
    end
    if (sent != 2) fail($sformatf("good verdict in the start cycle: %0d orders sent", sent));
    if (busy.tmpl[ver.tmpl] || busy.rules[ver.rules])
      fail("good verdict in the start cycle: versions still in use after the orders");
  endtask

  // A story whose frame outlasts many newer stories keeps its own fields. Its fire after 90
  // newer stories gives its order, and its fire after 200 a QUEUE_FULL record, both with the
  // story's own ID, sequence and frame ToD.
  task automatic test_old_story();
    /*verilator no_inline_task*/
    int lengths[$];
    int x;
    int n;
    longint x_id;
    longint x_seq;
    longint x_tod;
    int orders;
    int drops;
    lengths = {8, 8};
    setup_tables(lengths, 0);
    close_open_stories();
    start_story(0, x);
    x_id  = story[0].story_id;
    x_seq = story[0].seq;
    x_tod = story[0].tod_frame;
    tick();
    for (int k = 1; k <= 200; k++) begin
      start_story(1, n);
      tick();
      // the order leaves before more stories start, so that it is not stale when picked
      if (k == 90) begin
        put_fire(0, x, 256'h1, 0);
        tick();
        repeat (100) tick();
      end
    end
    put_fire(0, x, 256'h2, 0);
    tick();
    repeat (10) tick();
    put_verdict(0, x, 0);
    tick();
    close_open_stories();
    drain(300);
    orders = 0;
    drops  = 0;
    foreach (dut_log[i]) begin
      if (int'(dut_log[i].story) == x && dut_log[i].lane == 1'b0) begin
        if (dut_log[i].story_id != x_id || dut_log[i].seq != x_seq ||
            dut_log[i].tod_frame != x_tod) begin
          fail($sformatf("old story: %s record of rule %0d with another story's fields",
                         dut_log[i].kind.name(), dut_log[i].rule));
        end
        if (dut_log[i].kind inside {WT_EV_ORDER, WT_EV_ORDER_LATE} && dut_log[i].rule == 0)
          orders++;
        if (dut_log[i].kind == WT_EV_QUEUE_FULL && dut_log[i].rule == 1) drops++;
      end
    end
    if (orders != 1)
      fail($sformatf("old story: fire after 90 newer stories gave %0d orders", orders));
    if (drops != 1)
      fail($sformatf("old story: stale fire after 200 newer stories gave %0d QUEUE_FULL records",
                     drops));
  endtask

  // MAIN
  int seed = 1;

  task automatic compare_results(input string what);
    /*verilator no_inline_task*/
    string model_sorted[$];
    string dut_sorted  [$];
    model_sorted = m_events;
    dut_sorted   = dut_events;
    model_sorted.sort();
    dut_sorted.sort();
    if (dut_counts[WT_CNT_EVENTS_DROPPED] == 0) begin
      if (model_sorted.size() != dut_sorted.size()) begin
        fail($sformatf("%s: %0d events, model %0d", what, dut_sorted.size(), model_sorted.size()));
      end
      for (int i = 0; i < model_sorted.size() && i < dut_sorted.size(); i++) begin
        if (model_sorted[i] != dut_sorted[i]) begin
          fail($sformatf("%s: event %s, model %s", what, dut_sorted[i], model_sorted[i]));
          break;
        end
      end
    end
    foreach (m_counts[k]) begin
      if (k == WT_CNT_EVENTS_DROPPED) continue;
      if (longint'(m_counts[k]) != dut_counts[k]) begin
        fail($sformatf("%s: counter %0d is %0d, model %0d", what, k, dut_counts[k], m_counts[k]));
      end
    end
  endtask

  // Records still inside the unit at a line reset are lost with it: every event the unit
  // gave must be in the model, and the model's extra ones must be from the last cycles.
  task automatic compare_at_reset();
    /*verilator no_inline_task*/
    int missing[string];
    int extra_kinds[32];
    foreach (m_events[i]) missing[m_events[i]] += 1;
    foreach (dut_events[i]) begin
      if (missing.exists(dut_events[i]) && missing[dut_events[i]] > 0) missing[dut_events[i]] -= 1;
      else fail({"before reset: event not in the model: ", dut_events[i]});
    end
    foreach (missing[key]) begin
      int at_cycle;
      if (missing[key] == 0) continue;
      at_cycle = 0;
      for (int i = key.len() - 1; i > 0; i--) begin
        if (key[i] == "c" && key[i-1] == " ") begin
          void'($sscanf(key.substr(i + 1, key.len() - 1), "%d", at_cycle));
          break;
        end
      end
      if (((now - at_cycle) & 16'hffff) > 24) fail({"before reset: event lost by the unit: ", key});
    end
    foreach (m_counts[k]) begin
      if (k == WT_CNT_EVENTS_DROPPED) continue;
      if (dut_counts[k] > longint'(m_counts[k]) || longint'(m_counts[k]) - dut_counts[k] > 24) begin
        fail($sformatf("before reset: counter %0d is %0d, model %0d", k, dut_counts[k], m_counts[k]
             ));
      end
    end
    clear_results();
  endtask

  task automatic clear_results();
    m_events.delete();
    dut_events.delete();
    dut_log.delete();
    story_count_at.delete();
    foreach (m_counts[k]) m_counts[k] = 0;
    foreach (dut_counts[k]) dut_counts[k] = 0;
  endtask

  task automatic run(input string name, input int which);
    /*verilator no_inline_task*/
    clear_results();
    test_errors = 0;
    case (which)
      0: test_exact_n();
      1: test_further();
      2: test_collisions();
      3: test_overload();
      4: test_replay_cut();
      5: test_fcs();
      6: test_slot_reuse();
      7: test_kill();
      8: test_caps();
      9: test_reset_mid_order();
      10: random_traffic(6000, 12, 0);
      11: random_traffic(6000, 4, 1);
      12: test_further_on_time();
      13: test_record_stamps();
      14: test_sustained();
      15: test_rearm_cycle();
      16: test_start_verdict();
      17: test_old_story();
      18: test_template_clear();
      default: ;
    endcase
    drain(200);
    compare_results(name);
    // random traffic reuses story numbers and rules, so only the directed tests look up stamps
    if (which != 10 && which != 11) check_delays(name);
    $display("tb_wt_ord: %s done at cycle %0d, %0d events, %0d errors", name, now,
             dut_events.size(), errors);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("debug_from=%d", debug_from)) begin
    end
    if ($value$plusargs("debug_to=%d", debug_to)) begin
    end
    void'($urandom(seed));
    model_on = 1;
    ver = '0;
    settings = '0;
    settings.story_cap = 8'hff;
    settings.second_cap = 16'hffff;
    settings.order_id_base = 64'h0100_0000_0000_0000;
    kill_pin = 0;
    ord_tready = 1;
    idle_inputs();
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    run("exact N", 0);
    run("further orders", 1);
    run("DR-5 collisions", 2);
    run("DR-4 overload", 3);
    run("replay cut", 4);
    run("DR-6 FCS", 5);
    run("slot reuse", 6);
    run("kill", 7);
    run("caps", 8);
    run("DR-9 reset", 9);
    run("random", 10);
    run("random with reset", 11);
    run("further on time", 12);
    run("record stamps", 13);
    run("sustained first orders", 14);
    run("re-arm cycle", 15);
    run("verdict in the start cycle", 16);
    run("old story", 17);
    run("template clear", 18);
    clear_results();
    test_errors = 0;
    test_both_lanes();
    $display("tb_wt_ord: both lanes done at cycle %0d, %0d errors", now, errors);
    clear_results();
    test_errors = 0;
    test_story_age();
    $display("tb_wt_ord: story age done at cycle %0d, %0d errors", now, errors);
    clear_results();
    test_errors = 0;
    test_stalls();
    model_on = 1;
    if (errors == 0) begin
      $display("tb_wt_ord: %0d cycles, %0d beats checked against the model", now, port_beats);
      $display("PASS tb_wt_ord");
      $finish;
    end else begin
      $display("FAIL tb_wt_ord: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
