# Hold repair after clock tree synthesis, past the buffer cap of the flow's own repair

# The flow's repair stops at a fifth of the design in buffers, which left hold at BC short
# in the wide datapath tops, where every short path from an input needs a buffer chain.
# tsk_jettime_edge registers some 9,000 input bits straight from its ports on a die sized by
# its pins, so each of them needs a chain, and at 60 % its repair stopped with thousands of
# inputs short whenever its tree came out a few tens of ps deeper than the port clock.
set hold_buffer_percent 60
if {$::env(DESIGN_NAME) eq "tsk_jettime_edge"} {
  set hold_buffer_percent 100
}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $hold_buffer_percent
detailed_placement
