# Hold repair after the clock tree

# Inputs and macro data pins need more hold buffers than the flow's default cap of 20%
# of the cells allows, because the port minimum delays leave the clock tree's insertion
# delay to be made up in the data path.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
