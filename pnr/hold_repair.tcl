# Hold repair after the clock tree, with a higher buffer limit

# The 100 ps clock uncertainty applies to hold as well, so at the fast corner nearly every
# short register-to-register path needs a delay cell. The flow's own repair stops at a fifth
# of the instance count in buffers, which these blocks pass, so we repair again with room for
# that many. A unit that sets HOLD_SLACK_MARGIN is repaired to that margin here too.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
