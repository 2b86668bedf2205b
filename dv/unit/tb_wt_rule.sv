// Unit testbench of wt_rule against a cycle model of the rule evaluation.
module tb_wt_rule;
  import wt_pkg::*;

  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned Slots = 256;  // one slot per story number

  logic clk;
  logic rst_n;
  wt_release_t [1:0] release_beat;
  wt_story_rec_t [1:0] story;
  wt_twr_t twr;
  wt_ver_t ver;
  logic [WT_RULES-1:0] arm;
  logic [WT_RULES-1:0] rearm;
  logic enable;
  wt_fire_t [1:0] fire;
  logic [WT_RULES-1:0] armed;
  wt_busy_t busy;
  logic [WT_COUNTERS-1:0][1:0] count;

  wt_rule #(
      .CFG(WT_CFG_FULL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .release_beat(release_beat),
      .story(story),
      .twr(twr),
      .ver(ver),
      .arm(arm),
      .rearm(rearm),
      .enable(enable),
      .fire(fire),
      .armed(armed),
      .busy(busy),
      .count(count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  typedef struct {
    bit valid;
    bit known;
    int story;
    bit start;
    bit last;
    bit trunc;
    int stamp;
    bit [255:0] released;
    bit [255:0] seen;
    bit bank;
    int category;
  } m_release_t;

  wt_rule_t m_rules[2][256];
  bit [255:0] m_armed;
  bit m_slot_valid[Slots];
  int m_slot_story[Slots];
  bit m_slot_bank[Slots];
  int m_slot_category[Slots];
  bit [255:0] m_fired[2];
  m_release_t m_pipe1[2];
  m_release_t m_pipe2[2];
  bit m_exp_valid[2];
  int m_exp_story[2];
  int m_exp_stamp[2];
  bit [255:0] m_exp_rules[2];
  bit m_twr_pending;
  wt_twr_t m_twr_q;
  bit m_twr_bank;

  int errors = 0;
  int cycles = 0;
  int fires_seen = 0;
  int fire_events = 0;
  longint counter_fires = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycles, msg);
  endtask

  function automatic void model_reset();
    for (int b = 0; b < 2; b++) for (int r = 0; r < 256; r++) m_rules[b][r] = '0;
    m_armed = '0;
    for (int s = 0; s < Slots; s++) begin
      m_slot_valid[s] = 0;
      m_slot_story[s] = 0;
      m_slot_bank[s] = 0;
      m_slot_category[s] = 0;
    end
    for (int l = 0; l < 2; l++) begin
      m_fired[l] = '0;
      m_pipe1[l] = '{default: 0};
      m_pipe2[l] = '{default: 0};
      m_exp_valid[l] = 0;
      m_exp_story[l] = 0;
      m_exp_stamp[l] = 0;
      m_exp_rules[l] = '0;
    end
    m_twr_pending = 0;
  endfunction

  // A rule fires on match when every valid required ID is seen, one of them was released
  // now, no valid excluded ID is seen and its category is allowed; at end likewise at the
  // last release of an untruncated headline.
  function automatic bit m_matches(input wt_rule_t rule, input m_release_t rel);
    int n_required = 0;
    int n_seen = 0;
    int n_released = 0;
    bit excluded_hit = 0;
    if (!rule.enable) return 0;
    if (!rule.category_mask[rel.category]) return 0;
    for (int i = 0; i < 4; i++) begin
      if (rule.required[i].valid) begin
        n_required++;
        if (rel.seen[rule.required[i].id]) n_seen++;
        if (rel.released[rule.required[i].id]) n_released++;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (rule.excluded[i].valid && rel.seen[rule.excluded[i].id]) excluded_hit = 1;
    end
    if (excluded_hit || n_seen != n_required) return 0;
    if (rule.at_end) return rel.last && !rel.trunc;
    return n_required > 0 && n_released > 0;
  endfunction

  // One model cycle, called at the clock edge that ends the cycle.
  function automatic void model_step();
    bit [255:0] lane_fire[2];
    bit [255:0] cleared;
    cleared = '0;
    for (int l = 0; l < 2; l++) begin
      lane_fire[l] = '0;
      if (m_pipe2[l].valid) begin
        if (m_pipe2[l].start) m_fired[l] = '0;
        if (m_pipe2[l].known && enable) begin
          for (int r = 0; r < 256; r++) begin
            wt_rule_t rule;
            rule = m_rules[m_pipe2[l].bank][r];
            if (m_matches(rule, m_pipe2[l]) && (m_armed[r] || rule.rearm) && !cleared[r] && !m_fired[l][r]) begin
              lane_fire[l][r] = 1;
              m_fired[l][r]   = 1;
              if (!rule.rearm) cleared[r] = 1;
            end
          end
        end
        if (m_pipe2[l].last || m_pipe2[l].trunc) begin
          int s = m_pipe2[l].story % Slots;
          if (m_slot_story[s] == m_pipe2[l].story) m_slot_valid[s] = 0;
        end
      end
      m_exp_valid[l] = lane_fire[l] != 0;
      m_exp_story[l] = m_pipe2[l].story;
      m_exp_stamp[l] = m_pipe2[l].stamp;
      m_exp_rules[l] = lane_fire[l];
    end
    m_armed = (m_armed & ~cleared) | arm | rearm;
    m_pipe2 = m_pipe1;
    for (int l = 0; l < 2; l++) begin
      int s = int'(release_beat[l].story) % Slots;
      m_pipe1[l].valid = release_beat[l].valid;
      m_pipe1[l].known = m_slot_valid[s] && m_slot_story[s] == int'(release_beat[l].story);
      m_pipe1[l].story = release_beat[l].story;
      m_pipe1[l].start = release_beat[l].start;
      m_pipe1[l].last = release_beat[l].last;
      m_pipe1[l].trunc = release_beat[l].trunc;
      m_pipe1[l].stamp = release_beat[l].stamp;
      m_pipe1[l].released = release_beat[l].released;
      m_pipe1[l].seen = release_beat[l].seen;
      m_pipe1[l].bank = m_slot_bank[s];
      m_pipe1[l].category = m_slot_category[s];
    end
    for (int l = 0; l < 2; l++) begin
      if (story[l].valid) begin
        int s = int'(story[l].story) % Slots;
        m_slot_valid[s] = 1;
        m_slot_story[s] = story[l].story;
        m_slot_bank[s] = story[l].ver.rules;
        m_slot_category[s] = story[l].category;
      end
    end
    if (m_twr_pending) begin
      int rule_index = m_twr_q.addr >> 2;
      int word = m_twr_q.addr & 3;
      bit [128:0] bits;
      bits = m_rules[m_twr_bank][rule_index];
      if (word == 0) bits[63:0] = m_twr_q.data;
      else if (word == 1) bits[127:64] = m_twr_q.data;
      else if (word == 2) bits[128] = m_twr_q.data[0];
      m_rules[m_twr_bank][rule_index] = bits;
    end
    m_twr_pending = twr.valid && twr.table_id == WT_TBL_RULE && twr.addr < 16'd1024;
    m_twr_q = twr;
    m_twr_bank = ~ver.rules;
  endfunction

  // CHECKER
  always @(posedge clk) begin
    cycles++;
    if (cycles > MaxCycles) begin
      $display("FAIL tb_wt_rule: watchdog at cycle %0d", cycles);
      $fatal(1);
    end
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (fire[l].valid !== m_exp_valid[l]) begin
          fail($sformatf("lane %0d fire valid %0b, model %0b", l, fire[l].valid, m_exp_valid[l]));
        end else if (m_exp_valid[l]) begin
          fires_seen++;
          if (fire[l].rules !== m_exp_rules[l] || int'(fire[l].story) != m_exp_story[l] ||
              int'(fire[l].stamp) != m_exp_stamp[l] || fire[l].lane !== 1'(l)) begin
            fail($sformatf(
                 "lane %0d fire story %0d stamp %0d rules %h, model story %0d stamp %0d rules %h",
                 l,
                 fire[l].story,
                 fire[l].stamp,
                 fire[l].rules,
                 m_exp_story[l],
                 m_exp_stamp[l],
                 m_exp_rules[l]
                 ));
          end
        end
      end
      if (armed !== m_armed) fail("armed flags differ from the model");
      if (int'(count[WT_CNT_FIRES]) != int'(m_exp_valid[0]) + int'(m_exp_valid[1])) begin
        fail("fire counter differs from the model");
      end
      counter_fires += count[WT_CNT_FIRES];
      for (int s = 0; s < Slots; s++) begin
        if (m_slot_valid[s] && !busy.rules[m_slot_bank[s]]) begin
          fail($sformatf("bank %0d of story %0d not reported busy", m_slot_bank[s], m_slot_story[s]
               ));
        end
      end
      model_step();
    end else begin
      model_reset();
    end
  end

  // STIMULUS HELPERS
  int story_counter = 0;
  bit [255:0] lane_seen[2];
  int stamp_counter = 0;

  function automatic wt_rule_t make_rule(input int req[$], input int exc[$], input bit at_end,
                                         input bit rearm_mode, input bit [63:0] cats,
                                         input int tmpl);
    wt_rule_t rule;
    rule = '0;
    rule.enable = 1;
    rule.at_end = at_end;
    rule.rearm = rearm_mode;
    foreach (req[i]) begin
      rule.required[i].valid = 1;
      rule.required[i].id = 8'(req[i]);
    end
    foreach (exc[i]) begin
      rule.excluded[i].valid = 1;
      rule.excluded[i].id = 8'(exc[i]);
    end
    rule.category_mask  = cats;
    rule.template_index = 8'(tmpl);
    return rule;
  endfunction

  task automatic idle_inputs();
    release_beat = '0;
    story = '0;
    twr = '0;
    arm = '0;
    rearm = '0;
  endtask

  task automatic tick();
    @(negedge clk);
    idle_inputs();
  endtask

  // Writes a rule into the shadow bank, three table records.
  task automatic write_rule(input int index, input wt_rule_t rule);
    bit [191:0] bits;
    bits = 192'(rule);
    for (int w = 0; w < 3; w++) begin
      twr.valid = 1;
      twr.table_id = WT_TBL_RULE;
      twr.addr = 16'(index * 4 + w);
      twr.data = bits[w*64+:64];
      tick();
    end
  endtask

  task automatic flip_rules();
    ver.rules = ~ver.rules;
    tick();
  endtask

  task automatic arm_rules(input bit [255:0] mask);
    arm = mask;
    tick();
  endtask

  // Story start on a lane; returns the story number.
  task automatic start_story(input int lane, input int category, output int number);
    number = story_counter % 256;
    story_counter++;
    story[lane].valid = 1;
    story[lane].lane = 1'(lane);
    story[lane].story = 8'(number);
    story[lane].category = 6'(category);
    story[lane].ver = ver;
    lane_seen[lane] = '0;
  endtask

  task automatic put_release(input int lane, input int number, input bit start, input bit last,
                             input bit trunc, input int ids[$]);
    bit [255:0] released;
    released = '0;
    foreach (ids[i]) released[ids[i]] = 1;
    if (start) lane_seen[lane] = '0;
    lane_seen[lane] |= released;
    release_beat[lane].valid = 1;
    release_beat[lane].story = 8'(number);
    release_beat[lane].start = start;
    release_beat[lane].last = last;
    release_beat[lane].trunc = trunc;
    release_beat[lane].stamp = 16'(stamp_counter);
    release_beat[lane].released = released;
    release_beat[lane].seen = lane_seen[lane];
    stamp_counter++;
  endtask

  task automatic reset_dut(input int hold);
    rst_n = 0;
    idle_inputs();
    repeat (hold) @(negedge clk);
    rst_n = 1;
  endtask

  // Fire count of one rule on one lane, seen on the fire outputs.
  int lane_rule_fires[2][256];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (fire[l].valid) begin
          fire_events++;
          for (int r = 0; r < 256; r++) if (fire[l].rules[r]) lane_rule_fires[l][r]++;
        end
      end
    end
  end

  task automatic clear_fire_counts();
    for (int l = 0; l < 2; l++) for (int r = 0; r < 256; r++) lane_rule_fires[l][r] = 0;
  endtask

  task automatic expect_fires(input int lane, input int rule, input int n, input string what);
    if (lane_rule_fires[lane][rule] != n) begin
      fail($sformatf(
           "%s: lane %0d rule %0d fired %0d times, expected %0d",
           what,
           lane,
           rule,
           lane_rule_fires[lane][rule],
           n
           ));
    end
  endtask

  // DIRECTED TESTS
  task automatic test_logic();
    int s0;
    int s1;
    int s2;
    int empty[$];
    empty = {};
    clear_fire_counts();
    // rule 1: 10 AND 11 NOT 12; rule 2: category 5 only; rule 3: at end, 20;
    // rule 4: no required IDs, never on match; rule 5: at end with no IDs
    write_rule(1, make_rule('{10, 11}, '{12}, 0, 1, '1, 1));
    write_rule(2, make_rule('{13}, empty, 0, 1, 64'h20, 2));
    write_rule(3, make_rule('{20}, empty, 1, 1, '1, 3));
    write_rule(4, make_rule(empty, empty, 0, 1, '1, 4));
    write_rule(5, make_rule(empty, empty, 1, 1, 64'h2, 5));
    flip_rules();
    arm_rules('1);
    start_story(0, 1, s0);
    tick();
    put_release(0, s0, 1, 0, 0, '{10});
    tick();
    put_release(0, s0, 0, 0, 0, '{13});
    tick();
    put_release(0, s0, 0, 0, 0, '{11, 20});
    tick();
    put_release(0, s0, 0, 1, 0, '{10});
    tick();
    repeat (5) tick();
    expect_fires(0, 1, 1, "AND rule");
    expect_fires(0, 2, 0, "category rule outside its mask");
    expect_fires(0, 3, 1, "at-end rule");
    expect_fires(0, 4, 0, "rule without required IDs");
    expect_fires(0, 5, 1, "at-end rule without IDs");
    // excluded ID seen before, category 5, truncated end
    clear_fire_counts();
    start_story(1, 5, s1);
    tick();
    put_release(1, s1, 1, 0, 0, '{12, 13});
    tick();
    put_release(1, s1, 0, 0, 0, '{10, 11});
    tick();
    put_release(1, s1, 0, 1, 1, '{20});
    tick();
    repeat (5) tick();
    expect_fires(1, 1, 0, "NOT rule with excluded ID seen");
    expect_fires(1, 2, 1, "category rule inside its mask");
    expect_fires(1, 3, 0, "at-end rule on truncated headline");
    expect_fires(1, 5, 0, "at-end rule outside its mask");
    // release with both IDs at once and a second hit of the same pair
    clear_fire_counts();
    start_story(0, 1, s2);
    tick();
    put_release(0, s2, 1, 0, 0, '{10, 11});
    tick();
    put_release(0, s2, 0, 1, 0, '{11});
    tick();
    repeat (5) tick();
    expect_fires(0, 1, 1, "one fire per story and rule");
  endtask

  task automatic test_oneshot();
    int s0;
    int s1;
    int empty[$];
    empty = {};
    clear_fire_counts();
    write_rule(30, make_rule('{30}, empty, 0, 0, '1, 0));
    write_rule(31, make_rule('{30}, empty, 0, 1, '1, 0));
    flip_rules();
    arm_rules(256'(1) << 30 | 256'(1) << 31);
    for (int k = 0; k < 2; k++) begin
      start_story(0, 0, s0);
      tick();
      put_release(0, s0, 1, 1, 0, '{30});
      tick();
      repeat (5) tick();
    end
    expect_fires(0, 30, 1, "one-shot rule over two stories");
    expect_fires(0, 31, 2, "re-arming rule over two stories");
    if (armed[30]) fail("one-shot rule still armed after its fire");
    // rearm pulse from the order side
    rearm[30] = 1;
    tick();
    tick();
    if (!armed[30]) fail("rearm pulse did not arm the rule");
    start_story(1, 0, s1);
    tick();
    put_release(1, s1, 1, 1, 0, '{30});
    tick();
    repeat (5) tick();
    expect_fires(1, 30, 1, "one-shot rule after rearm");
  endtask

  // DR-12: both lanes fire one one-shot rule at distance 0, 1 and 2 cycles.
  task automatic test_dr12();
    int empty[$];
    empty = {};
    write_rule(40, make_rule('{40}, empty, 0, 0, '1, 0));
    write_rule(41, make_rule('{41}, empty, 0, 1, '1, 0));
    flip_rules();
    for (int distance = 0; distance < 3; distance++) begin
      int sa;
      int sb;
      clear_fire_counts();
      arm_rules(256'(3) << 40);
      start_story(0, 0, sa);
      start_story(1, 0, sb);
      tick();
      put_release(0, sa, 1, 0, 0, '{40, 41});
      if (distance == 0) put_release(1, sb, 1, 0, 0, '{40, 41});
      tick();
      for (int d = 1; d <= distance; d++) begin
        if (d == distance) put_release(1, sb, 1, 0, 0, '{40, 41});
        tick();
      end
      put_release(0, sa, 0, 1, 0, empty);
      put_release(1, sb, 0, 1, 0, empty);
      tick();
      repeat (6) tick();
      expect_fires(0, 40, 1, $sformatf("DR-12 distance %0d lane A", distance));
      expect_fires(1, 40, 0, $sformatf("DR-12 distance %0d lane B", distance));
      expect_fires(0, 41, 1, $sformatf("DR-12 distance %0d re-arming lane A", distance));
      expect_fires(1, 41, 1, $sformatf("DR-12 distance %0d re-arming lane B", distance));
    end
  endtask

  // Arm pulse in the cycle the fire clears the flag: the rule stays armed.
  task automatic test_arm_race();
    int s0;
    int empty[$];
    empty = {};
    clear_fire_counts();
    write_rule(50, make_rule('{50}, empty, 0, 0, '1, 0));
    flip_rules();
    arm_rules(256'(1) << 50);
    start_story(0, 0, s0);
    tick();
    put_release(0, s0, 1, 1, 0, '{50});
    tick();
    tick();
    arm[50] = 1;  // release at t, armed flags read and cleared at t + 2
    tick();
    tick();
    expect_fires(0, 50, 1, "arm race fire");
    if (!armed[50]) fail("arm pulse lost against a fire in the same cycle");
  endtask

  // A story keeps its latched bank while the next story uses the new one.
  task automatic test_bank_switch();
    int s0;
    int s1;
    int empty[$];
    empty = {};
    clear_fire_counts();
    write_rule(60, make_rule('{60}, empty, 0, 1, '1, 0));
    flip_rules();
    arm_rules(256'(1) << 60 | 256'(1) << 61);
    start_story(0, 0, s0);
    tick();
    put_release(0, s0, 1, 0, 0, '{61});
    tick();
    // new bank: rule 60 off, rule 61 on
    write_rule(60, make_rule('{60}, empty, 0, 1, '0, 0));
    write_rule(61, make_rule('{61}, empty, 0, 1, '1, 0));
    flip_rules();
    start_story(1, 0, s1);
    tick();
    put_release(0, s0, 0, 1, 0, '{60});
    put_release(1, s1, 1, 0, 0, '{60});
    tick();
    put_release(1, s1, 0, 1, 0, '{61});
    tick();
    repeat (5) tick();
    expect_fires(0, 60, 1, "old story on its latched bank");
    expect_fires(0, 61, 0, "old story ignores the new bank");
    expect_fires(1, 60, 0, "new story on the new bank");
    expect_fires(1, 61, 1, "new story on the new bank");
  endtask

  task automatic test_enable();
    int s0;
    int empty[$];
    empty = {};
    clear_fire_counts();
    write_rule(70, make_rule('{70}, empty, 0, 1, '1, 0));
    flip_rules();
    arm_rules(256'(1) << 70);
    enable = 0;
    start_story(0, 0, s0);
    tick();
    put_release(0, s0, 1, 1, 0, '{70});
    tick();
    repeat (5) tick();
    enable = 1;
    expect_fires(0, 70, 0, "fire while disabled");
  endtask

  // A story stays known while newer stories start and end on the other lane, up to 255 of
  // them, so its later releases still fire.
  task automatic test_newer_stories();
    int s0;
    int empty[$];
    int counts[3];
    empty  = {};
    counts = '{16, 95, 255};
    write_rule(80, make_rule('{80}, empty, 0, 1, '1, 0));
    write_rule(81, make_rule('{81}, empty, 1, 1, '1, 0));
    flip_rules();
    foreach (counts[c]) begin
      clear_fire_counts();
      start_story(0, 2, s0);
      tick();
      put_release(0, s0, 1, 0, 0, '{82});
      tick();
      for (int k = 0; k < counts[c]; k++) begin
        int n;
        start_story(1, 2, n);
        tick();
        put_release(1, n, 1, 1, 0, '{82});
        tick();
      end
      put_release(0, s0, 0, 0, 0, '{80});
      tick();
      put_release(0, s0, 0, 1, 0, '{81});
      tick();
      repeat (5) tick();
      expect_fires(0, 80, 1, $sformatf("on-match rule after %0d newer stories", counts[c]));
      expect_fires(0, 81, 1, $sformatf("at-end rule after %0d newer stories", counts[c]));
    end
  endtask

  // RANDOM TRAFFIC
  int rand_ids = 12;

  function automatic wt_rule_t random_rule();
    wt_rule_t rule;
    int n_req;
    int n_exc;
    rule = '0;
    rule.enable = ($urandom_range(0, 9) != 0);
    rule.at_end = ($urandom_range(0, 3) == 0);
    rule.rearm = $urandom_range(0, 1);
    n_req = $urandom_range(0, 4);
    n_exc = $urandom_range(0, 2);
    for (int i = 0; i < 4; i++) begin
      rule.required[i].valid = (i < n_req) ? 1'b1 : ($urandom_range(0, 7) == 0);
      rule.required[i].id = 8'($urandom_range(0, rand_ids - 1));
      if (rule.required[i].valid == 0) rule.required[i].id = 8'($urandom);
    end
    for (int i = 0; i < 2; i++) begin
      rule.excluded[i].valid = (i < n_exc);
      rule.excluded[i].id = 8'($urandom_range(0, rand_ids + 3));
    end
    rule.category_mask  = {$urandom, $urandom} | {$urandom, $urandom};
    rule.template_index = 8'($urandom);
    return rule;
  endfunction

  task automatic load_random_bank(input int n_rules);
    for (int r = 0; r < n_rules; r++) write_rule($urandom_range(0, 255), random_rule());
  endtask

  typedef struct {
    bit active;
    int number;
    int left;
    bit first;
  } lane_story_t;

  task automatic random_traffic(input int n_cycles, input bit with_reset);
    lane_story_t lanes[2];
    int reset_at;
    lanes[0] = '{default: 0};
    lanes[1] = '{default: 0};
    reset_at = with_reset ? $urandom_range(n_cycles / 4, n_cycles / 2) : -1;
    for (int c = 0; c < n_cycles; c++) begin
      if (c == reset_at) begin
        reset_dut($urandom_range(1, 3));
        lanes[0].active = 0;
        lanes[1].active = 0;
        // first cycle after reset: a rule write, an arm and a story start together
        twr.valid = 1;
        twr.table_id = WT_TBL_RULE;
        twr.addr = 16'(4 * 7);
        twr.data = {$urandom, $urandom};
        arm = {8{$urandom}};
        tick();
        load_random_bank(40);
        flip_rules();
        continue;
      end
      for (int l = 0; l < 2; l++) begin
        if (!lanes[l].active) begin
          if ($urandom_range(0, 3) == 0) begin
            int n;
            start_story(l, $urandom_range(0, 63), n);
            lanes[l].active = 1;
            lanes[l].number = n;
            lanes[l].left   = $urandom_range(1, 8);
            lanes[l].first  = 1;
          end
        end else if ($urandom_range(0, 2) != 0) begin
          int ids  [$];
          bit last;
          ids = {};
          for (int k = $urandom_range(0, 3); k > 0; k--)
          ids.push_back($urandom_range(0, rand_ids + 3));
          last = (lanes[l].left == 1);
          put_release(l, lanes[l].number, lanes[l].first, last, last && $urandom_range(0, 5) == 0,
                      ids);
          lanes[l].first = 0;
          lanes[l].left--;
          if (last) lanes[l].active = 0;
        end
      end
      if ($urandom_range(0, 6) == 0) arm = {8{$urandom}} & {8{$urandom}};
      if ($urandom_range(0, 9) == 0) rearm = {8{$urandom}} & {8{$urandom}} & {8{$urandom}};
      if ($urandom_range(0, 199) == 0) enable = ~enable;
      if (!busy.rules[~ver.rules] && !twr.valid && $urandom_range(0, 30) == 0) begin
        wt_rule_t rule;
        bit [191:0] bits;
        rule = random_rule();
        bits = 192'(rule);
        twr.valid = 1;
        twr.table_id = WT_TBL_RULE;
        twr.addr = 16'($urandom_range(0, 255) * 4 + $urandom_range(0, 2));
        twr.data = bits[(twr.addr&3)*64+:64];
      end
      tick();
      if (!busy.rules[~ver.rules] && $urandom_range(0, 150) == 0) begin
        ver.rules = ~ver.rules;
      end
    end
    enable = 1;
    repeat (10) tick();
  endtask

  // MAIN
  int seed = 1;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    ver = '0;
    enable = 1;
    idle_inputs();
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    // first cycle after reset: a story start and a rule write together
    begin
      int s0;
      start_story(0, 3, s0);
      twr.valid = 1;
      twr.table_id = WT_TBL_RULE;
      twr.addr = 16'(4 * 9 + 2);
      twr.data = 64'h1;
      tick();
    end
    test_logic();
    test_oneshot();
    test_dr12();
    test_arm_race();
    test_bank_switch();
    test_enable();
    test_newer_stories();
    load_random_bank(80);
    flip_rules();
    load_random_bank(80);
    random_traffic(20000, 0);
    random_traffic(20000, 1);
    repeat (10) tick();
    if (fires_seen < 100) fail($sformatf("random traffic gave only %0d fires", fires_seen));
    if (errors == 0) begin
      $display("tb_wt_rule: %0d cycles, %0d fire records checked", cycles, fires_seen);
      $display("PASS tb_wt_rule");
      $finish;
    end else begin
      $display("FAIL tb_wt_rule: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
