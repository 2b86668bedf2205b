// Lowest and second lowest rule of a rule set with their map entries, as a tree of log depth.
module wt_ord_lowest
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter bit SECOND = 1'b1  // search the second lowest rule as well
) (
    input wt_rule_set_t rules,

    input logic [1:0][WT_RULES-1:0][WT_TMPL_W-1:0] map_tmpl,
    input logic [1:0][WT_RULES-1:0]                map_oneshot,

    output logic         any,         // a rule is set
    output logic         two,         // two rules or more are set, with SECOND
    output wt_ord_pick_t first,       // zero without a rule
    output wt_ord_pick_t second,      // zero without two rules, or without SECOND
    output wt_rule_set_t first_rest,  // rules without the lowest
    output wt_rule_set_t second_rest  // rules without the two lowest, with SECOND
);

  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = WT_RULES / GroupW;
  localparam int unsigned Levels = $clog2(Groups);
  localparam int unsigned GroupIndexW = $clog2(GroupW);

  // map entries of a rule in both banks
  typedef struct packed {
    logic [1:0][WT_TMPL_W-1:0] tmpl;
    logic [1:0] oneshot;
  } entry_t;

  // Rules of a group, counted up to two, with the two lowest by their place in the group. The
  // indexes and entries of a rule that is not there are zero.
  typedef struct packed {
    logic any;
    logic two;
    logic [GroupIndexW-1:0] first_index;
    entry_t first_entry;
    logic [GroupIndexW-1:0] second_index;
    entry_t second_entry;
  } group_t;

  // Two neighbouring spans of a group, the lower one first
  function automatic group_t join_in_group(input group_t lower, input group_t upper);
    group_t joined;
    joined.any = lower.any || upper.any;
    joined.two = lower.two || upper.two || (lower.any && upper.any);
    joined.first_index = lower.any ? lower.first_index : upper.first_index;
    joined.first_entry = lower.any ? lower.first_entry : upper.first_entry;
    if (lower.two) begin
      joined.second_index = lower.second_index;
      joined.second_entry = lower.second_entry;
    end else if (lower.any) begin
      joined.second_index = upper.first_index;
      joined.second_entry = upper.first_entry;
    end else begin
      joined.second_index = upper.second_index;
      joined.second_entry = upper.second_entry;
    end
    return joined;
  endfunction

  // The three levels inside a group, from spans of one rule each
  function automatic group_t search_group(input logic [GroupW-1:0] bits,
                                          input entry_t [GroupW-1:0] entries);
    group_t [GroupW-1:0] span;
    for (int unsigned r = 0; r < GroupW; r++) begin
      span[r] = '0;
      if (bits[r]) begin
        span[r].any = 1'b1;
        span[r].first_index = GroupIndexW'(r);
        span[r].first_entry = entries[r];
      end
    end
    for (int unsigned width = 1; width < GroupW; width = width * 2) begin
      for (int unsigned r = 0; r < GroupW; r = r + 2 * width) begin
        span[r] = join_in_group(span[r], span[r+width]);
      end
    end
    return span[0];
  endfunction

  // GROUPS
  group_t [Groups-1:0] group;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      entry_t [GroupW-1:0] entries;
      for (int unsigned r = 0; r < GroupW; r++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          entries[r].tmpl[b] = map_tmpl[b][g*GroupW+r];
          entries[r].oneshot[b] = map_oneshot[b][g*GroupW+r];
        end
      end
      group[g] = search_group(rules[g*GroupW+:GroupW], entries);
    end
  end

  // SEARCH TREE
  // Level 0 holds the groups, and each level above joins pairs of the nodes below it, up to one
  // node over all rules. The index of a node's rule counts from the start of its span, so a
  // join puts one bit in front. Every level carries keep, so that synthesis cannot turn the
  // tree into a chain over the groups.
  for (genvar k = 0; k <= Levels; k++) begin : g_level
    localparam int unsigned Nodes = Groups >> k;
    localparam int unsigned IndexW = GroupIndexW + k;

    (* keep *) logic [Nodes-1:0] node_any;
    (* keep *) logic [Nodes-1:0][IndexW-1:0] first_index;
    (* keep *) entry_t [Nodes-1:0] first_entry;

    if (k == 0) begin : g_groups
      always_comb begin
        for (int unsigned n = 0; n < Nodes; n++) begin
          node_any[n] = group[n].any;
          first_index[n] = group[n].first_index;
          first_entry[n] = group[n].first_entry;
        end
      end
    end else begin : g_pairs
      always_comb begin
        for (int unsigned n = 0; n < Nodes; n++) begin
          logic lower_any;
          logic upper_any;
          lower_any = g_level[k-1].node_any[2*n];
          upper_any = g_level[k-1].node_any[2*n+1];
          node_any[n] = lower_any || upper_any;
          first_index[n] = lower_any ? {1'b0, g_level[k-1].first_index[2*n]} :
              {upper_any, g_level[k-1].first_index[2*n+1]};
          first_entry[n] = lower_any ?
              g_level[k-1].first_entry[2*n] : g_level[k-1].first_entry[2*n+1];
        end
      end
    end

    // The second lowest rule of a node is the second of its lower half when that half holds
    // two, the first of its upper half when it holds one, and else the second of its upper half.
    if (SECOND) begin : g_second
      (* keep *) logic [Nodes-1:0] node_two;
      (* keep *) logic [Nodes-1:0][IndexW-1:0] second_index;
      (* keep *) entry_t [Nodes-1:0] second_entry;

      if (k == 0) begin : g_groups
        always_comb begin
          for (int unsigned n = 0; n < Nodes; n++) begin
            node_two[n] = group[n].two;
            second_index[n] = group[n].second_index;
            second_entry[n] = group[n].second_entry;
          end
        end
      end else begin : g_pairs
        always_comb begin
          for (int unsigned n = 0; n < Nodes; n++) begin
            logic lower_any;
            logic lower_two;
            lower_any = g_level[k-1].node_any[2*n];
            lower_two = g_level[k-1].g_second.node_two[2*n];
            node_two[n] = lower_two || g_level[k-1].g_second.node_two[2*n+1] ||
                (lower_any && g_level[k-1].node_any[2*n+1]);
            if (lower_two) begin
              second_index[n] = {1'b0, g_level[k-1].g_second.second_index[2*n]};
              second_entry[n] = g_level[k-1].g_second.second_entry[2*n];
            end else if (lower_any) begin
              second_index[n] = {g_level[k-1].node_any[2*n+1], g_level[k-1].first_index[2*n+1]};
              second_entry[n] = g_level[k-1].first_entry[2*n+1];
            end else begin
              second_index[n] = {
                g_level[k-1].g_second.node_two[2*n+1], g_level[k-1].g_second.second_index[2*n+1]
              };
              second_entry[n] = g_level[k-1].g_second.second_entry[2*n+1];
            end
          end
        end
      end
    end
  end

  assign any = g_level[Levels].node_any[0];
  assign first = '{
          rule: g_level[Levels].first_index[0],
          tmpl: g_level[Levels].first_entry[0].tmpl,
          oneshot: g_level[Levels].first_entry[0].oneshot
      };

  if (SECOND) begin : g_second_out
    assign two = g_level[Levels].g_second.node_two[0];
    assign second = '{
            rule: g_level[Levels].g_second.second_index[0],
            tmpl: g_level[Levels].g_second.second_entry[0].tmpl,
            oneshot: g_level[Levels].g_second.second_entry[0].oneshot
        };
  end else begin : g_no_second
    assign two = 1'b0;
    assign second = '0;
  end

  // GROUPS UNDER EACH GROUP
  // Rules in the groups under each group, counted up to two, by spans that double at each
  // level. A span that is a node of the search tree is taken from the tree, and the spans that
  // are joined here carry keep, so that synthesis does not chain them either.
  logic [Levels:0][Groups-1:0] under_any;
  logic [Levels:0][Groups-1:0] under_two;

  assign under_any[0] = {g_level[0].node_any[Groups-2:0], 1'b0};

  if (SECOND) begin : g_under_groups
    assign under_two[0] = {g_level[0].g_second.node_two[Groups-2:0], 1'b0};
  end else begin : g_no_under_groups
    assign under_two[0] = '0;
  end

  for (genvar k = 1; k <= Levels; k++) begin : g_under
    localparam int unsigned Span = 1 << (k - 1);
    for (genvar g = 0; g < Groups; g++) begin : g_group
      if (g <= Span) begin : g_same
        assign under_any[k][g] = under_any[k-1][g];
        assign under_two[k][g] = under_two[k-1][g];
      end else if ((g % (2 * Span)) == 0) begin : g_node
        assign under_any[k][g] = g_level[k].node_any[g/(2*Span)-1];
        if (SECOND) begin : g_count
          assign under_two[k][g] = g_level[k].g_second.node_two[g/(2*Span)-1];
        end else begin : g_no_count
          assign under_two[k][g] = 1'b0;
        end
      end else begin : g_join
        (* keep *) logic joined_any;
        assign joined_any = under_any[k-1][g-Span] || under_any[k-1][g];
        assign under_any[k][g] = joined_any;
        if (SECOND) begin : g_count
          (* keep *) logic joined_two;
          assign joined_two = under_two[k-1][g-Span] || under_two[k-1][g] ||
              (under_any[k-1][g-Span] && under_any[k-1][g]);
          assign under_two[k][g] = joined_two;
        end else begin : g_no_count
          assign under_two[k][g] = 1'b0;
        end
      end
    end
  end

  // RULES LEFT
  // A rule stays when one rule, or two, lie under it, in the groups under its own or in its
  // group under it.
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      logic [GroupW-1:0] bits;
      logic [GroupW-1:0] one_under;  // a rule of the group under this one
      logic [GroupW-1:0] two_under;  // two of them
      logic groups_any;
      logic groups_two;
      bits = rules[g*GroupW+:GroupW];
      one_under = bits << 1;
      two_under = '0;
      for (int unsigned width = 1; width < GroupW; width = width * 2) begin
        two_under = two_under | (two_under << width) | (one_under & (one_under << width));
        one_under = one_under | (one_under << width);
      end
      groups_any = under_any[Levels][g];
      groups_two = under_two[Levels][g];
      first_rest[g*GroupW+:GroupW] = bits & ({GroupW{groups_any}} | one_under);
      second_rest[g*GroupW+:GroupW] = SECOND ? (bits & ({GroupW{groups_two}} |
          ({GroupW{groups_any}} & one_under) | two_under)) : '0;
    end
  end

  // ASSERTIONS
  if ((Groups * GroupW != WT_RULES) || ((1 << Levels) != Groups) ||
      (GroupIndexW + Levels != WT_RULE_W)) begin : g_size_check
    $error("wt_ord_lowest: the rules do not fill a tree of whole groups");
  end

endmodule
