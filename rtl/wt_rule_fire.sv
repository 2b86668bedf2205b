// Story slots, stage registers, armed flags and fire records around the rule groups.
module wt_rule_fire
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type release_t = wt_release_t,
    parameter type story_t = wt_story_rec_t,
    parameter type fire_t = wt_fire_t,
    parameter type twr_t = wt_twr_t,
    parameter int unsigned GROUPS = 16,
    localparam int unsigned GROUP_RULES = CFG.rules / GROUPS,
    localparam int unsigned RULE_INDEX_W = $clog2(GROUP_RULES),
    localparam int unsigned WORD_W = 64
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input release_t [WT_LANES-1:0] release_beat,
    input story_t   [WT_LANES-1:0] story,

    input twr_t    twr,
    input wt_ver_t ver,

    input logic [WT_RULES-1:0] arm,    // host pulses
    input logic [WT_RULES-1:0] rearm,  // retracted orders
    input logic                enable, // low until the host commits after a line reset

    // rule bank writes to the groups
    output logic [      GROUPS-1:0] write_valid,  // by group
    output logic                    write_bank,
    output logic [RULE_INDEX_W-1:0] write_rule,
    output logic [             1:0] write_word,
    output logic [      WORD_W-1:0] write_data,

    // stage one to the groups
    output logic       [WT_LANES-1:0]               beat_valid,     // release of a known story
    output logic       [WT_LANES-1:0]               beat_bank,
    output logic       [WT_LANES-1:0][WT_CAT_W-1:0] beat_category,
    output logic       [WT_LANES-1:0]               beat_complete,  // last beat, not truncated
    output wt_kw_set_t [WT_LANES-1:0]               beat_released,
    output wt_kw_set_t [WT_LANES-1:0]               beat_seen,

    // stage two registers of the groups
    input wt_rule_set_t [WT_LANES-1:0] candidate,
    input wt_rule_set_t [WT_LANES-1:0] oneshot,

    output fire_t    [   WT_LANES-1:0]      fire,
    output logic     [   WT_RULES-1:0]      armed,
    output wt_busy_t                        busy,
    output logic     [WT_COUNTERS-1:0][1:0] count
);

  localparam int unsigned Rules = CFG.rules;
  localparam int unsigned Stories = 1 << WT_STORY_W;
  localparam int unsigned RuleBits = $bits(wt_rule_t);
  localparam int unsigned RuleWords = (RuleBits + WORD_W - 1) / WORD_W;
  localparam wt_rule_set_t RuleMask = {WT_RULES{1'b1}} >> (WT_RULES - Rules);

  typedef struct packed {
    logic valid;
    logic bank;
    logic [WT_CAT_W-1:0] category;
  } slot_rec_t;

  typedef struct packed {
    logic                valid;
    logic                known;     // story found in its slot
    wt_story_t           story;
    logic                start;
    logic                last;
    logic                trunc;
    wt_stamp_t           stamp;
    wt_kw_set_t          released;
    wt_kw_set_t          seen;
    logic                bank;
    logic [WT_CAT_W-1:0] category;
  } stage_one_t;

  typedef struct packed {
    logic      valid;
    wt_story_t story;
    logic      start;
    logic      ends;   // last release of the story
    wt_stamp_t stamp;
    logic      bank;
  } stage_side_t;

  typedef struct packed {
    logic         valid;
    wt_story_t    story;
    logic         start;
    logic         ends;
    wt_stamp_t    stamp;
    logic         bank;
    wt_rule_set_t candidate;
    wt_rule_set_t oneshot;
  } stage_two_t;

  // TABLE WRITES
  twr_t twr_q;
  logic twr_bank_q;
  logic twr_rule_hit;
  logic [WT_RULE_W-1:0] twr_rule;
  logic [1:0] twr_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_q <= '0;
      twr_bank_q <= 1'b0;
    end else begin
      twr_q <= twr;
      twr_bank_q <= ~ver.rules;
    end
  end

  assign twr_rule = twr_q.addr[WT_RULE_W+1:2];
  assign twr_word = twr_q.addr[1:0];
  assign twr_rule_hit = twr_q.valid && (twr_q.table_id == WT_TBL_RULE) &&
      (twr_q.addr[15:WT_RULE_W+2] == '0) && (32'(twr_rule) < Rules) &&
      (32'(twr_word) < RuleWords);

  for (genvar g = 0; g < GROUPS; g++) begin : g_write
    assign write_valid[g] = twr_rule_hit && ((twr_rule >> RULE_INDEX_W) == WT_RULE_W'(g));
  end

  assign write_bank = twr_bank_q;
  assign write_rule = twr_rule[RULE_INDEX_W-1:0];
  assign write_word = twr_word;
  assign write_data = twr_q.data;

  // STORY SLOTS
  // A story's releases come on its own lane, so each lane keeps the stories it started, with a
  // slot for every story number. A story then stays known until its last release however many
  // newer stories start meanwhile. A start is written after the ends of its cycle, so a story
  // that starts on the number of one that ends keeps its slot.
  slot_rec_t [WT_LANES-1:0][Stories-1:0] slots;
  stage_one_t [WT_LANES-1:0] one_q;
  stage_side_t [WT_LANES-1:0] side_q;
  stage_two_t [WT_LANES-1:0] two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots <= '0;
    end else begin
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        if (two_q[lane].valid && two_q[lane].ends) begin
          slots[lane][two_q[lane].story].valid <= 1'b0;
        end
        if (story[lane].valid) begin
          slots[lane][story[lane].story] <= '{
              valid: 1'b1,
              bank: story[lane].ver.rules,
              category: story[lane].category
          };
        end
      end
    end
  end

  // STAGE ONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      one_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        slot_rec_t entry;
        entry = slots[lane][release_beat[lane].story];
        one_q[lane].valid <= release_beat[lane].valid;
        one_q[lane].known <= entry.valid;
        one_q[lane].story <= release_beat[lane].story;
        one_q[lane].start <= release_beat[lane].start;
        one_q[lane].last <= release_beat[lane].last;
        one_q[lane].trunc <= release_beat[lane].trunc;
        one_q[lane].stamp <= release_beat[lane].stamp;
        one_q[lane].released <= release_beat[lane].released;
        one_q[lane].seen <= release_beat[lane].seen;
        one_q[lane].bank <= entry.bank;
        one_q[lane].category <= entry.category;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      beat_valid[lane] = one_q[lane].valid && one_q[lane].known;
      beat_bank[lane] = one_q[lane].bank;
      beat_category[lane] = one_q[lane].category;
      beat_complete[lane] = one_q[lane].last && !one_q[lane].trunc;
      beat_released[lane] = one_q[lane].released;
      beat_seen[lane] = one_q[lane].seen;
    end
  end

  // STAGE TWO
  // The candidate and one-shot bits of this stage are registered in the groups.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        side_q[lane].valid <= one_q[lane].valid;
        side_q[lane].story <= one_q[lane].story;
        side_q[lane].start <= one_q[lane].start;
        side_q[lane].ends  <= one_q[lane].last || one_q[lane].trunc;
        side_q[lane].stamp <= one_q[lane].stamp;
        side_q[lane].bank  <= one_q[lane].bank;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      two_q[lane] = '{
          valid: side_q[lane].valid,
          story: side_q[lane].story,
          start: side_q[lane].start,
          ends: side_q[lane].ends,
          stamp: side_q[lane].stamp,
          bank: side_q[lane].bank,
          candidate: candidate[lane],
          oneshot: oneshot[lane]
      };
    end
  end

  // ARM AND FIRE
  // Both lanes read and clear the armed flags here, lane A first, so a one-shot rule
  // can never fire on both lanes.
  logic [WT_RULES-1:0] armed_q;
  wt_rule_set_t [WT_LANES-1:0] fired_q;
  wt_story_t [WT_LANES-1:0] fired_story_q;
  wt_rule_set_t [WT_LANES-1:0] fired_base;
  wt_rule_set_t [WT_LANES-1:0] fires;
  wt_rule_set_t [WT_LANES-1:0] clears;
  logic [WT_RULES-1:0] armed_next;

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      fired_base[lane] = (two_q[lane].start || (two_q[lane].story != fired_story_q[lane])) ?
          '0 : fired_q[lane];
    end
    // A re-arming rule passes without its armed flag.
    fires[0] = (two_q[0].valid && enable) ?
        (two_q[0].candidate & ~fired_base[0] & (armed_q | ~two_q[0].oneshot)) : '0;
    clears[0] = fires[0] & two_q[0].oneshot;
    fires[1] = (two_q[1].valid && enable) ?
        (two_q[1].candidate & ~fired_base[1] & (armed_q | ~two_q[1].oneshot) & ~clears[0]) : '0;
    clears[1] = fires[1] & two_q[1].oneshot;
    // An arm pulse in the cycle of a fire leaves the rule armed, because the host's
    // write is the later intent.
    armed_next = (armed_q & ~(clears[0] | clears[1])) | arm | rearm;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      fired_q <= '0;
      fired_story_q <= '0;
      fire <= '0;
    end else begin
      armed_q <= armed_next;
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        if (two_q[lane].valid) begin
          fired_q[lane] <= fired_base[lane] | fires[lane];
          fired_story_q[lane] <= two_q[lane].story;
        end
        fire[lane].valid <= |fires[lane];
        fire[lane].lane  <= 1'(lane);
        fire[lane].story <= two_q[lane].story;
        fire[lane].stamp <= two_q[lane].stamp;
        fire[lane].rules <= fires[lane];
      end
    end
  end

  assign armed = armed_q;

  // BUSY AND COUNT
  always_comb begin
    busy = '0;
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      for (int unsigned s = 0; s < Stories; s++) begin
        if (slots[lane][s].valid) begin
          busy.rules[slots[lane][s].bank] = 1'b1;
        end
      end
    end
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      if (one_q[lane].valid) begin
        busy.rules[one_q[lane].bank] = 1'b1;
      end
      if (two_q[lane].valid) begin
        busy.rules[two_q[lane].bank] = 1'b1;
      end
    end
  end

  always_comb begin
    count = '0;
    count[WT_CNT_FIRES] = 2'(fire[0].valid) + 2'(fire[1].valid);
  end

  // ASSERTIONS
  a_config :
  assert property (@(posedge clk) Rules <= WT_RULES && Rules > 0 && Rules == GROUPS * GROUP_RULES)
  else $error("wt_rule_fire: rule count out of range or not a whole number of groups");

  a_oneshot_once :
  assert property (@(posedge clk) disable iff (!rst_n) (fires[0] & fires[1] & two_q[0].oneshot) == '0)
  else $error("wt_rule_fire: one-shot rule fired on both lanes");

  a_fire_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (((fires[0] & two_q[0].oneshot) | (fires[1] & two_q[1].oneshot)) & ~armed_q) == '0)
  else $error("wt_rule_fire: fire of a one-shot rule that is not armed");

  a_fire_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> ((fires[0] | fires[1]) == '0))
  else $error("wt_rule_fire: fire while disabled");

  a_fire_once :
  assert property (@(posedge clk) disable iff (!rst_n) ((fires[0] & fired_base[0]) | (fires[1] & fired_base[1])) == '0)
  else $error("wt_rule_fire: rule fired twice for one story");

  a_fire_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) fire[0].valid |-> (fire[0].rules != '0))
  else $error("wt_rule_fire: empty fire");

  a_candidate_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((candidate[0] | candidate[1]) & ~RuleMask) == '0)
  else $error("wt_rule_fire: candidate of a rule past the configured count");

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane_assert
    a_release_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) release_beat[lane].valid &&
        story[lane].valid |-> story[lane].story != release_beat[lane].story)
    else $error("wt_rule_fire: release on lane %0d in the start cycle of its story", lane);

    a_start_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        story[lane].valid |=> slots[lane][$past(story[lane].story)].valid)
    else $error("wt_rule_fire: story started on lane %0d without a valid slot", lane);
  end

endmodule
