// Search tree of the order unit's lowest rules against the plain searches.
`ifdef WT_FORMAL

// FORMAL HARNESS
// The tree has no state, so a proof of one step covers every rule set, bank and map. Both
// forms are checked, with and without the second lowest rule. The intake and the expander
// compare the same in simulation, so the file has no bound form.
module wt_ord_lowest_formal
  import wt_pkg::*;
  import wt_ord_pkg::*;
(
    input wt_rule_set_t                                    rules,
    input logic                                            bank,
    input logic         [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl,
    input logic         [1:0][WT_RULES-1:0]                map_oneshot
);

  logic both_any;
  logic both_two;
  wt_ord_pick_t both_first;
  wt_ord_pick_t both_second;
  wt_rule_set_t both_first_rest;
  wt_rule_set_t both_second_rest;
  logic lowest_any;
  logic lowest_two;
  wt_ord_pick_t lowest_first;
  wt_ord_pick_t lowest_second;
  wt_rule_set_t lowest_first_rest;
  wt_rule_set_t lowest_second_rest;
  wt_ord_split_t plain_first;  // split at the lowest rule
  wt_ord_split_t plain_second;  // split of the rules after it

  wt_ord_lowest #(
      .SECOND(1'b1)
  ) u_both (
      .rules(rules),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot),
      .any(both_any),
      .two(both_two),
      .first(both_first),
      .second(both_second),
      .first_rest(both_first_rest),
      .second_rest(both_second_rest)
  );

  wt_ord_lowest #(
      .SECOND(1'b0)
  ) u_lowest (
      .rules(rules),
      .map_tmpl(map_tmpl),
      .map_oneshot(map_oneshot),
      .any(lowest_any),
      .two(lowest_two),
      .first(lowest_first),
      .second(lowest_second),
      .first_rest(lowest_first_rest),
      .second_rest(lowest_second_rest)
  );

  assign plain_first  = wt_ord_split(rules, bank, map_tmpl, map_oneshot);
  assign plain_second = wt_ord_split(plain_first.rest, bank, map_tmpl, map_oneshot);

  // ASSERTIONS
  always_comb begin
    a_first : assert (wt_ord_split_of(both_first, both_first_rest, bank) == plain_first);
    a_second : assert (wt_ord_split_of(both_second, both_second_rest, bank) == plain_second);
    a_count : assert ((both_any == (rules != '0)) && (both_two == (plain_first.rest != '0)));
    a_first_alone : assert (wt_ord_split_of(lowest_first, lowest_first_rest, bank) == plain_first);
    a_count_alone : assert (lowest_any == (rules != '0));
    a_second_alone : assert (!lowest_two && (lowest_second == '0) && (lowest_second_rest == '0));
  end

  // COVERS
  always_comb begin
    c_far : cover (both_two && (both_first.rule < 8'd8) && (both_second.rule >= 8'd248));
  end

endmodule

`endif
