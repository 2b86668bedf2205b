// Rule evaluators, one per lane, with shared armed flags and double-buffered rule banks.
module wt_rule
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type release_t = wt_release_t,
    parameter type story_t = wt_story_rec_t,
    parameter type fire_t = wt_fire_t,
    parameter type twr_t = wt_twr_t
) (
    input logic clk,
    input logic rst_n,

    input release_t [WT_LANES-1:0] release_beat,
    input story_t   [WT_LANES-1:0] story,

    input twr_t    twr,
    input wt_ver_t ver,

    input logic [WT_RULES-1:0] arm,    // host pulses
    input logic [WT_RULES-1:0] rearm,  // retracted orders
    input logic                enable, // low until the host commits after a line reset

    output fire_t    [   WT_LANES-1:0]      fire,
    output logic     [   WT_RULES-1:0]      armed,
    output wt_busy_t                        busy,
    output logic     [WT_COUNTERS-1:0][1:0] count
);

  localparam int unsigned Rules = CFG.rules;
  localparam int unsigned GroupSize = 16;
  localparam int unsigned GroupRules = (Rules < GroupSize) ? Rules : GroupSize;
  localparam int unsigned Groups = Rules / GroupRules;
  localparam int unsigned RuleIndexW = $clog2(GroupRules);
  localparam int unsigned WordW = 64;

  logic [Groups-1:0] write_valid;
  logic write_bank;
  logic [RuleIndexW-1:0] write_rule;
  logic [1:0] write_word;
  logic [WordW-1:0] write_data;

  logic [WT_LANES-1:0] beat_valid;
  logic [WT_LANES-1:0] beat_bank;
  logic [WT_LANES-1:0][WT_CAT_W-1:0] beat_category;
  logic [WT_LANES-1:0] beat_complete;
  wt_kw_set_t [WT_LANES-1:0] beat_released;
  wt_kw_set_t [WT_LANES-1:0] beat_seen;

  logic [Groups-1:0][WT_LANES-1:0][GroupRules-1:0] group_candidate;
  logic [Groups-1:0][WT_LANES-1:0][GroupRules-1:0] group_oneshot;
  wt_rule_set_t [WT_LANES-1:0] candidate;
  wt_rule_set_t [WT_LANES-1:0] oneshot;

  // SLOTS, STAGES AND FIRE
  wt_rule_fire #(
      .CFG(CFG),
      .release_t(release_t),
      .story_t(story_t),
      .fire_t(fire_t),
      .twr_t(twr_t),
      .GROUPS(Groups)
  ) u_fire (
      .clk(clk),
      .rst_n(rst_n),
      .release_beat(release_beat),
      .story(story),
      .twr(twr),
      .ver(ver),
      .arm(arm),
      .rearm(rearm),
      .enable(enable),
      .write_valid(write_valid),
      .write_bank(write_bank),
      .write_rule(write_rule),
      .write_word(write_word),
      .write_data(write_data),
      .beat_valid(beat_valid),
      .beat_bank(beat_bank),
      .beat_category(beat_category),
      .beat_complete(beat_complete),
      .beat_released(beat_released),
      .beat_seen(beat_seen),
      .candidate(candidate),
      .oneshot(oneshot),
      .fire(fire),
      .armed(armed),
      .busy(busy),
      .count(count)
  );

  // RULE GROUPS
  for (genvar g = 0; g < Groups; g++) begin : g_group
    wt_rule_group #(
        .RULES(GroupRules)
    ) u_group (
        .clk(clk),
        .rst_n(rst_n),
        .write_valid(write_valid[g]),
        .write_bank(write_bank),
        .write_rule(write_rule),
        .write_word(write_word),
        .write_data(write_data),
        .beat_valid(beat_valid),
        .beat_bank(beat_bank),
        .beat_category(beat_category),
        .beat_complete(beat_complete),
        .beat_released(beat_released),
        .beat_seen(beat_seen),
        .candidate(group_candidate[g]),
        .oneshot(group_oneshot[g])
    );
  end

  always_comb begin
    candidate = '0;
    oneshot   = '0;
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        candidate[lane][g*GroupRules+:GroupRules] = group_candidate[g][lane];
        oneshot[lane][g*GroupRules+:GroupRules]   = group_oneshot[g][lane];
      end
    end
  end

  // ASSERTIONS
  a_config :
  assert property (@(posedge clk) Rules == Groups * GroupRules)
  else $error("wt_rule: rule count not a whole number of groups");

endmodule
