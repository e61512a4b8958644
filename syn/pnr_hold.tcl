# Hold repair after the clock tree

# Repair hold again with a larger buffer budget where the flow's own pass
# stopped at its cap. Wide buses from input ports into the RAM macros need
# several buffers on every bit at the 30 ps minimum input delay.
set hold_margin $::env(HOLD_SLACK_MARGIN)
set hold_slack [worst_slack -min]
puts [format "pnr_hold: worst hold slack %.2f after the clock tree, margin %s" $hold_slack $hold_margin]
if {$hold_slack < $hold_margin} {
  repair_timing -hold -setup_margin 0 -hold_margin $hold_margin \
    -max_buffer_percent $::env(CB_HOLD_BUFFER_PERCENT) -verbose
  detailed_placement
  check_placement -verbose
  puts [format "pnr_hold: worst hold slack %.2f after the second repair" [worst_slack -min]]
}
