// Armed flag ownership and fire-once properties of the rule evaluators.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the unit, whose own implications the proof front end cannot take. The rule
// count is cut to RULES; every width stays at full size.
module wt_rule_taps
  import wt_pkg::*;
#(
    parameter int unsigned RULES = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  wt_release_t   [WT_LANES-1:0] release_beat,
    input  wt_story_rec_t [WT_LANES-1:0] story,
    input  wt_twr_t                      twr,
    input  wt_ver_t                      ver,
    input  logic          [WT_RULES-1:0] arm,
    input  logic          [WT_RULES-1:0] rearm,
    input  logic                         enable,
    output wt_fire_t      [WT_LANES-1:0] fire,
    output logic          [WT_RULES-1:0] armed,
    output logic          [WT_LANES-1:0] stage_valid,
    output logic          [WT_LANES-1:0] stage_start,
    output logic          [WT_LANES-1:0] stage_ends,
    output wt_story_t     [WT_LANES-1:0] stage_story,
    output wt_rule_set_t  [WT_LANES-1:0] stage_oneshot,
    output wt_rule_set_t  [WT_LANES-1:0] stage_candidate,
    output wt_rule_set_t  [WT_LANES-1:0] fires,
    output wt_rule_set_t  [WT_LANES-1:0] fired_q,
    output wt_story_t     [WT_LANES-1:0] fired_story_q,
    output logic          [WT_LANES-1:0] early_valid,
    output logic          [WT_LANES-1:0] early_start,
    output logic          [WT_LANES-1:0] early_ends,
    output wt_story_t     [WT_LANES-1:0] early_story
);

  function automatic wt_cfg_t reduced_cfg();
    wt_cfg_t cfg;
    cfg = WT_CFG_FULL;
    cfg.rules = RULES;
    return cfg;
  endfunction

  localparam wt_cfg_t CFG = reduced_cfg();

  wt_rule #(
      .CFG(CFG)
  ) u_rule (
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
      .busy(),
      .count()
  );

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    assign stage_valid[lane] = u_rule.u_fire.two_q[lane].valid;
    assign stage_start[lane] = u_rule.u_fire.two_q[lane].start;
    assign stage_ends[lane] = u_rule.u_fire.two_q[lane].ends;
    assign stage_story[lane] = u_rule.u_fire.two_q[lane].story;
    assign stage_oneshot[lane] = u_rule.u_fire.two_q[lane].oneshot;
    assign stage_candidate[lane] = u_rule.u_fire.two_q[lane].candidate;
    assign early_valid[lane] = u_rule.u_fire.one_q[lane].valid;
    assign early_start[lane] = u_rule.u_fire.one_q[lane].start;
    assign early_ends[lane] = u_rule.u_fire.one_q[lane].last || u_rule.u_fire.one_q[lane].trunc;
    assign early_story[lane] = u_rule.u_fire.one_q[lane].story;
  end

  assign fires = u_rule.u_fire.fires;
  assign fired_q = u_rule.u_fire.fired_q;
  assign fired_story_q = u_rule.u_fire.fired_story_q;

endmodule

`else

// The fire stage is the second register stage of the unit (the release of cycle t is
// there in cycle t + 2). A story's releases on one lane run from its start release to its
// last or truncated one, and no other release of that lane comes between.
module wt_rule_props
  import wt_pkg::*;
#(
    parameter int unsigned RULES = WT_RULES
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic         [WT_RULES-1:0] arm,
    input logic         [WT_RULES-1:0] rearm,
    input logic         [WT_LANES-1:0] stage_valid,
    input logic         [WT_LANES-1:0] stage_start,
    input logic         [WT_LANES-1:0] stage_ends,
    input wt_rule_set_t [WT_LANES-1:0] stage_oneshot,
    input wt_rule_set_t [WT_LANES-1:0] fires
);

  // ARMINGS
  // An arming is made by an ARM pulse or an automatic re-arm, and a one-shot fire uses it
  // up. A set in the cycle of the fire makes a new arming.
  logic [RULES-1:0] arming;
  logic [RULES-1:0] oneshot_a;
  logic [RULES-1:0] oneshot_b;
  logic [RULES-1:0] fire_a;
  logic [RULES-1:0] fire_b;

  assign oneshot_a = RULES'(fires[0] & stage_oneshot[0]);
  assign oneshot_b = RULES'(fires[1] & stage_oneshot[1]);
  assign fire_a = RULES'(fires[0]);
  assign fire_b = RULES'(fires[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arming <= '0;
    end else begin
      arming <= (arming & ~(oneshot_a | oneshot_b)) | RULES'(arm) | RULES'(rearm);
    end
  end

  // STORY FIRES
  // Rules already fired by the story open on each lane.
  logic [WT_LANES-1:0][RULES-1:0] story_fired;
  logic [WT_LANES-1:0][RULES-1:0] story_before;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    assign story_before[lane] = stage_start[lane] ? '0 : story_fired[lane];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        story_fired[lane] <= '0;
      end else if (stage_valid[lane]) begin
        story_fired[lane] <= stage_ends[lane] ? '0 : (story_before[lane] | RULES'(fires[lane]));
      end
    end
  end

  // ASSERTIONS
  // Each property is one expression under its clock, so the proof and the simulator
  // read the same text.
  a_oneshot_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (oneshot_a & fire_b) == '0)
  else $error("wt_rule_props: both lanes fired one one-shot rule from one arming");

  a_oneshot_armed :
  assert property (@(posedge clk) disable iff (!rst_n) ((oneshot_a | oneshot_b) & ~arming) == '0)
  else $error("wt_rule_props: one-shot fire without an unused arming");

  a_story_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) (fire_a & story_before[0]) == '0)
  else $error("wt_rule_props: lane A fired a rule twice for one story");

  a_story_once_b :
  assert property (@(posedge clk) disable iff (!rst_n) (fire_b & story_before[1]) == '0)
  else $error("wt_rule_props: lane B fired a rule twice for one story");

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
module wt_rule_formal
  import wt_pkg::*;
#(
    parameter int unsigned RULES = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input wt_release_t   [WT_LANES-1:0] release_beat,
    input wt_story_rec_t [WT_LANES-1:0] story,
    input wt_twr_t                      twr,
    input wt_ver_t                      ver,
    input logic          [WT_RULES-1:0] arm,
    input logic          [WT_RULES-1:0] rearm,
    input logic                         enable
);

  wt_fire_t [WT_LANES-1:0] fire;
  logic [WT_RULES-1:0] armed;
  logic [WT_LANES-1:0] stage_valid;
  logic [WT_LANES-1:0] stage_start;
  logic [WT_LANES-1:0] stage_ends;
  wt_story_t [WT_LANES-1:0] stage_story;
  wt_rule_set_t [WT_LANES-1:0] stage_oneshot;
  wt_rule_set_t [WT_LANES-1:0] stage_candidate;
  wt_rule_set_t [WT_LANES-1:0] fires;
  wt_rule_set_t [WT_LANES-1:0] fired_q;
  wt_story_t [WT_LANES-1:0] fired_story_q;
  logic [WT_LANES-1:0] early_valid;
  logic [WT_LANES-1:0] early_start;
  logic [WT_LANES-1:0] early_ends;
  wt_story_t [WT_LANES-1:0] early_story;

  // The taps come elaborated at their default size, which RULES here must match.
  wt_rule_taps u_taps (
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
      .stage_valid(stage_valid),
      .stage_start(stage_start),
      .stage_ends(stage_ends),
      .stage_story(stage_story),
      .stage_oneshot(stage_oneshot),
      .stage_candidate(stage_candidate),
      .fires(fires),
      .fired_q(fired_q),
      .fired_story_q(fired_story_q),
      .early_valid(early_valid),
      .early_start(early_start),
      .early_ends(early_ends),
      .early_story(early_story)
  );

  wt_rule_props #(
      .RULES(RULES)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .arm(arm),
      .rearm(rearm),
      .stage_valid(stage_valid),
      .stage_start(stage_start),
      .stage_ends(stage_ends),
      .stage_oneshot(stage_oneshot),
      .fires(fires)
  );

  // ENVIRONMENT
  // Every run starts in reset. Releases of a lane come story by story, as the equalizer
  // sends them.
  logic started = 1'b0;
  logic [WT_LANES-1:0] open_in;
  wt_story_t [WT_LANES-1:0] open_story;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_in[lane] <= 1'b0;
        open_story[lane] <= '0;
      end else if (release_beat[lane].valid) begin
        open_in[lane] <= !(release_beat[lane].last || release_beat[lane].trunc);
        open_story[lane] <= release_beat[lane].story;
      end
    end

    always_comb begin
      if (rst_n && release_beat[lane].valid) begin
        assume (release_beat[lane].start == !open_in[lane]);
        if (open_in[lane]) begin
          assume (release_beat[lane].story == open_story[lane]);
        end
      end
    end
  end

  // PROOF LEMMAS
  // Invariants of every reachable state, asserted so that the induction needs no depth.
  // Each pipeline stage keeps its own view of the story open on the lane, and the
  // unit's fired set and armed flags agree with those of the properties.
  logic [WT_LANES-1:0] early_open;
  wt_story_t [WT_LANES-1:0] early_open_story;
  logic [WT_LANES-1:0] stage_open;
  wt_story_t [WT_LANES-1:0] stage_open_story;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lemma
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_open[lane] <= 1'b0;
        early_open_story[lane] <= '0;
        stage_open[lane] <= 1'b0;
        stage_open_story[lane] <= '0;
      end else begin
        if (early_valid[lane]) begin
          early_open[lane] <= !early_ends[lane];
          early_open_story[lane] <= early_story[lane];
        end
        if (stage_valid[lane]) begin
          stage_open[lane] <= !stage_ends[lane];
          stage_open_story[lane] <= stage_story[lane];
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (early_valid[lane]) begin
          assert (open_in[lane] == !early_ends[lane]);
          assert (open_story[lane] == early_story[lane]);
          assert (early_start[lane] == !early_open[lane]);
          assert (!early_open[lane] || early_story[lane] == early_open_story[lane]);
        end else begin
          assert (open_in[lane] == early_open[lane]);
          assert (!open_in[lane] || open_story[lane] == early_open_story[lane]);
        end
        if (stage_valid[lane]) begin
          assert (early_open[lane] == !stage_ends[lane]);
          assert (early_open_story[lane] == stage_story[lane]);
          assert (stage_start[lane] == !stage_open[lane]);
          assert (!stage_open[lane] || stage_story[lane] == stage_open_story[lane]);
        end else begin
          assert (early_open[lane] == stage_open[lane]);
          assert (!early_open[lane] || early_open_story[lane] == stage_open_story[lane]);
        end
        if (stage_open[lane]) begin
          assert (fired_story_q[lane] == stage_open_story[lane]);
          assert (fired_q[lane][RULES-1:0] == u_props.story_fired[lane]);
        end else begin
          assert (u_props.story_fired[lane] == '0);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_props.arming == armed[RULES-1:0]);
    end
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && u_props.oneshot_a[0] && stage_valid[1] && stage_oneshot[1][0] &&
        stage_candidate[1][0]);
    cover (rst_n && u_props.fire_a[1] && !stage_start[0] && !stage_ends[0]);
    cover (rst_n && u_props.oneshot_b[0] && (arm[0] || rearm[0]));
  end

endmodule

`else

// SIMULATION BINDING
bind wt_rule_fire wt_rule_props #(
    .RULES(Rules)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .arm(arm),
    .rearm(rearm),
    .stage_valid({two_q[1].valid, two_q[0].valid}),
    .stage_start({two_q[1].start, two_q[0].start}),
    .stage_ends({two_q[1].ends, two_q[0].ends}),
    .stage_oneshot({two_q[1].oneshot, two_q[0].oneshot}),
    .fires(fires)
);

`endif

`endif
