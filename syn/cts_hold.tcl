# Hold repair after clock tree synthesis, past the buffer cap of the flow's own repair

# The flow's repair stops at a fifth of the design in buffers, which left hold at BC short
# in the wide datapath tops, where every short path from an input needs a buffer chain
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
