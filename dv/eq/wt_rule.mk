# Part runs of the rule unit: the rule group, one circuit for all 16 groups, and the fire module.
# Each part gets the defaults of its parameters.
EQ_BOXES_wt_rule := wt_rule_group wt_rule_fire
