# HOLD AT PORTS
# Hold repair of the clock tree stage stops at its default share of new buffers, which a unit
# whose inputs go straight to registers can reach. It is run again with the unit's own share.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(WT_HOLD_BUFFER_PERCENT)
detailed_placement
