# One port clock latency spans both corners, so unit outputs read some 60 ps
# worse for hold at the fast corner than they are, and the flow's own repair
# stops at its buffer limit before they are met. Repair hold once more with a
# larger allowance, then legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
