# hold repair past the flow's buffer limit
# A unit's inputs are launched 50 ps after the ideal clock edge while its
# flops and macros see the propagated tree, so nearly every input path needs
# hold buffers, more than the 20% of the instance count that one repair allows.
# A repair that still runs out of buffers is reported and left to the final
# timing report, which fails the layout.
if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose} message]} {
  puts "hold repair after clock tree synthesis stopped: $message"
}
detailed_placement
check_placement -verbose
