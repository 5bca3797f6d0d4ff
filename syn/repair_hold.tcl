# Hold repair past the buffer limit

# Pad hold paths past the flow's default share of buffers, because the 50 ps minimum
# port delay and the 50 ps clock uncertainty, which applies to hold too, need more than
# that share. The margin is HOLD_SLACK_MARGIN, which syn/config.mk raises for some units.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
