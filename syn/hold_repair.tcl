# After the clock tree: hold repair goes on past the flow's cap of 20 % new buffers, because the
# 50 ps minimum delays of the data inputs need up to 500 ps each against the tree's latency
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
