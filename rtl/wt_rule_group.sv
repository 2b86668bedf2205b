// A group of rules: both banks of its rules and their match test on both lanes.
module wt_rule_group
  import wt_pkg::*;
#(
    parameter int unsigned RULES = 16,
    localparam int unsigned RULE_INDEX_W = $clog2(RULES),
    localparam int unsigned WORD_W = 64
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // rule bank writes
    input logic                    write_valid,  // to this group
    input logic                    write_bank,
    input logic [RULE_INDEX_W-1:0] write_rule,
    input logic [             1:0] write_word,
    input logic [      WORD_W-1:0] write_data,

    // stage one
    input logic       [WT_LANES-1:0]               beat_valid,     // release of a known story
    input logic       [WT_LANES-1:0]               beat_bank,
    input logic       [WT_LANES-1:0][WT_CAT_W-1:0] beat_category,
    input logic       [WT_LANES-1:0]               beat_complete,  // last beat, not truncated
    input wt_kw_set_t [WT_LANES-1:0]               beat_released,
    input wt_kw_set_t [WT_LANES-1:0]               beat_seen,

    // stage two
    output logic [WT_LANES-1:0][RULES-1:0] candidate,
    output logic [WT_LANES-1:0][RULES-1:0] oneshot
);

  localparam int unsigned RuleBits = $bits(wt_rule_t);
  localparam int unsigned RuleWords = (RuleBits + WORD_W - 1) / WORD_W;
  localparam int unsigned TopWordW = RuleBits - (RuleWords - 1) * WORD_W;

  // RULE BANKS
  wt_rule_t [1:0][RULES-1:0] bank_rules;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned r = 0; r < RULES; r++) begin
          bank_rules[b][r] <= '0;
        end
      end
    end else if (write_valid) begin
      for (int unsigned w = 0; w < RuleWords; w++) begin
        if (32'(write_word) == w) begin
          if (w == RuleWords - 1) begin
            bank_rules[write_bank][write_rule][w*WORD_W+:TopWordW] <= write_data[TopWordW-1:0];
          end else begin
            bank_rules[write_bank][write_rule][w*WORD_W+:WORD_W] <= write_data;
          end
        end
      end
    end
  end

  // MATCH TEST
  function automatic logic rule_matches(input wt_rule_t rule, input wt_kw_set_t seen,
                                        input wt_kw_set_t released,
                                        input logic [WT_CAT_W-1:0] category, input logic complete);
    logic all_seen;
    logic any_released;
    logic any_required;
    logic none_excluded;
    logic common;
    logic matched;
    all_seen = 1'b1;
    any_released = 1'b0;
    any_required = 1'b0;
    none_excluded = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      if (rule.required[i].valid) begin
        any_required = 1'b1;
        all_seen = all_seen & seen[rule.required[i].id];
        any_released = any_released | released[rule.required[i].id];
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (rule.excluded[i].valid) begin
        none_excluded = none_excluded & ~seen[rule.excluded[i].id];
      end
    end
    common  = rule.enable && rule.category_mask[category] && all_seen && none_excluded;
    matched = rule.at_end ? (common && complete) : (common && any_required && any_released);
    return matched;
  endfunction

  logic [WT_LANES-1:0][RULES-1:0] candidate_next;
  logic [WT_LANES-1:0][RULES-1:0] oneshot_next;

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      for (int unsigned r = 0; r < RULES; r++) begin
        wt_rule_t rule;
        rule = bank_rules[beat_bank[lane]][r];
        candidate_next[lane][r] = beat_valid[lane] && rule_matches(
            rule, beat_seen[lane], beat_released[lane], beat_category[lane], beat_complete[lane]);
        oneshot_next[lane][r] = ~rule.rearm;
      end
    end
  end

  // STAGE TWO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate <= '0;
      oneshot   <= '0;
    end else begin
      candidate <= candidate_next;
      oneshot   <= oneshot_next;
    end
  end

  // ASSERTIONS
  a_config :
  assert property (@(posedge clk) RULES >= 2 && (RULES & (RULES - 1)) == 0 && RULES <= WT_RULES)
  else $error("wt_rule_group: group size out of range");

  a_candidate_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (candidate_next[0] == '0 || beat_valid[0]) && (candidate_next[1] == '0 || beat_valid[1]))
  else $error("wt_rule_group: candidate without a beat");

endmodule
