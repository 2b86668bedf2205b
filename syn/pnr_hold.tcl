# HOLD AT PORTS
# Hold repair of the clock tree stage stops at its default share of new buffers, which the
# padding of the port paths can reach. It is run again with the larger share of the settings.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(WT_HOLD_BUFFER_PERCENT)
detailed_placement
