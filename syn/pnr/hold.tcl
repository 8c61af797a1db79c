# Hold repair after the clock tree, with a wider buffer budget
# The port budget leaves 30 ps of minimum input delay, which is less than the
# clock tree latency, so a small unit with many inputs read straight into
# registers needs more hold buffers than the stock limit of the repair allows.
# The same repair pads the branches of the reset net where removal fails.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
