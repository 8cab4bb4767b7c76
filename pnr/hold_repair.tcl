# Every input of a small unit needs hold padding against the early alignment of the
# port clock, more buffers than the flow's own repair allows, so hold is repaired
# again without that limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
