# port timing from the tree
# The registers outside the block are taken to sit as far down the chip's
# tree as the block's own, so each port delay of the constraints is counted
# from the clock arrival at the block's register whose slow-corner arrival is
# the median of all its registers. That register's own arrival is used at
# each corner, so the fast corner's port checks see the fast tree. The delay
# values are those of the constraints file, and every port keeps its minimum
# and maximum delay.
proc median_clock_pin {} {
  set timed {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      lappend timed [list $arrival $pin]
    }
  }
  if {[llength $timed] == 0} {
    error "no clock arrival at any register clock pin"
  }
  set timed [lsort -real -index 0 $timed]
  return [lindex $timed [expr {[llength $timed] / 2}]]
}

proc constraint_value {name} {
  set sdc [open $::env(BLOCK_SDC_FILE)]
  set text [read $sdc]
  close $sdc
  if {![regexp -line "^set $name (\\S+)\$" $text -> value]} {
    error "no value of $name in $::env(BLOCK_SDC_FILE)"
  }
  return $value
}

lassign [median_clock_pin] port_latency reference_pin
set reference_name [get_full_name $reference_pin]
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk -reference_pin $reference_pin -max [constraint_value input_delay_max] $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin -min [constraint_value input_delay_min] $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max [constraint_value output_delay_max] [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min [constraint_value output_delay_min] [all_outputs]
puts "port delays counted from $reference_name, clock arrival $port_latency ps"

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
