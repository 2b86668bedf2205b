// Template index and one-shot mode of each rule, snooped from the rule table records.
module wt_ord_map
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type twr_t = wt_twr_t
) (
    input logic clk,
    input logic rst_n,

    input twr_t    twr,
    input wt_ver_t ver,

    output logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl,
    output logic [1:0][WT_RULES-1:0]                map_oneshot
);

  localparam int unsigned Rules = CFG.rules;
  localparam int unsigned RearmPos = $bits(wt_rule_t) - 3;  // rearm field of wt_rule_t
  localparam int unsigned RearmWord = RearmPos / 64;
  localparam int unsigned RearmBit = RearmPos % 64;

  twr_t twr_q;
  logic twr_bank_q;
  logic [WT_RULE_W-1:0] twr_rule;
  logic twr_rule_hit;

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
  assign twr_rule_hit = twr_q.valid && (twr_q.table_id == WT_TBL_RULE) &&
      (twr_q.addr[15:WT_RULE_W+2] == '0) && (32'(twr_rule) < Rules);

  // Rules past the configured count keep their reset values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_tmpl <= '0;
      map_oneshot <= '1;
    end else if (twr_rule_hit) begin
      if (twr_q.addr[1:0] == 2'd0) begin
        map_tmpl[twr_bank_q][twr_rule] <= twr_q.data[WT_TMPL_W-1:0];
      end
      if (32'(twr_q.addr[1:0]) == RearmWord) begin
        map_oneshot[twr_bank_q][twr_rule] <= ~twr_q.data[RearmBit];
      end
    end
  end

endmodule
