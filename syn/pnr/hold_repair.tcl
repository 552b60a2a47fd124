# The stock repair stops once hold buffers reach a fifth of the instances. The
# 60 ps clock uncertainty and the 50 ps minimum input delay put most flops of
# a unit in hold violation after the clock tree, so the limit is lifted here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
