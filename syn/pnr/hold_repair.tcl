# Clock tree hook: hold repair again, with room for more buffers than the
# flow's own pass, which stops at a fifth of the cells.
#
# The ports' virtual clock has one latency for both corners, so hold into the
# outputs at the fast corner and from the inputs at the slow corner asks for
# more buffers than the assembled design would. On the memory port and the
# sequencer the flow's pass ran out of buffers with hold still failing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement
