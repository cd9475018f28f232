# Hold repair after clock tree synthesis, with a larger buffer budget

# The fast corner's hold checks on ports and macro pins take more buffers than the
# default budget of 20 % of the cells, and a repair cut short leaves register paths unfixed.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
