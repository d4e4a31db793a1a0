# port clock latency
# The registers outside the block are taken to sit as far down the chip's
# tree as the block's own, so the virtual clock gets the median clock arrival
# at the block's register clock pins, at the slow corner where setup is
# timed. One mode times both corners, so the fast corner's output hold
# checks take the same, longer latency. Only a source latency stays on a
# virtual clock once the clocks are propagated.
proc median_clock_arrival {} {
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      lappend arrivals $arrival
    }
  }
  if {[llength $arrivals] == 0} {
    error "no clock arrival at any register clock pin"
  }
  set arrivals [lsort -real $arrivals]
  return [lindex $arrivals [expr {[llength $arrivals] / 2}]]
}

set port_latency [median_clock_arrival]
set_clock_latency -source $port_latency [get_clocks clk_ports]
puts "port clock latency: $port_latency ps"

# hold uncertainty after the tree
# The tree's skew is now timed, and jitter does not move the launch and
# capture of one edge apart, so hold keeps 10 ps. Setup keeps the 50 ps of
# the constraints.
set_clock_uncertainty -hold 10 [all_clocks]

# repair after the tree
proc instance_count {} {
  return [llength [[ord::get_db_block] getInsts]]
}

set before [instance_count]
repair_timing_helper
puts "instance count change by the repair after clock tree synthesis: [expr {[instance_count] - $before}]"
detailed_placement
check_placement -verbose
