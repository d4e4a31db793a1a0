# hold slack by endpoint before any repair
# Where the flow's own repair after clock tree synthesis is skipped, the
# endpoints that the margin reaches are written first, and that repair is run
# here, so that the report sees the tree before any buffer is inserted.
proc write_hold_endpoints {file_name margin} {
  set out [open $file_name w]
  puts $out "slack\tendpoint\tend_kind\tstartpoint\tstart_kind\tpoints\tlaunch_latency\tcapture_latency"
  set ends [find_timing_paths -path_delay min -group_path_count 10000000 -endpoint_path_count 1 \
    -slack_max $margin]
  foreach end $ends {
    set end_pin [get_property $end endpoint]
    set start_pin [get_property $end startpoint]
    puts $out [join [list [get_property $end slack] [get_full_name $end_pin] [pin_kind $end_pin] \
      [get_full_name $start_pin] [pin_kind $start_pin] [llength [get_property $end points]] \
      [clock_latency $start_pin] [clock_latency $end_pin]] "\t"]
  }
  close $out
  return [llength $ends]
}

proc pin_kind {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set cell [get_cells -of_objects $pin]
  if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
    return macro
  }
  if {[get_property $pin direction] eq "output"} {
    return register
  }
  set name [get_property $pin lib_pin_name]
  if {[string match -nocase *SET* $name] || [string match -nocase *RESET* $name]} {
    return async
  }
  return data
}

# clock arrival at the clock pin of the pin's own register or macro
proc clock_latency {pin} {
  if {[get_property $pin is_port]} {
    return NA
  }
  foreach clock_pin [get_pins -of_objects [get_cells -of_objects $pin]] {
    if {[get_property $clock_pin is_register_clock] || [get_property $clock_pin is_clock]} {
      return [get_property $clock_pin arrival_min_rise]
    }
  }
  return NA
}

proc instance_count {} {
  return [llength [[ord::get_db_block] getInsts]]
}

# hold uncertainty after the clock tree
# The constraints set one clock uncertainty for setup and hold before there is
# a tree. Once the tree is built its skew is timed, and jitter does not move
# the launch and capture of the same edge apart, so hold keeps only the value
# given here, beside the repair margin.
if {[env_var_exists_and_non_empty HOLD_CLOCK_UNCERTAINTY]} {
  set_clock_uncertainty -hold $::env(HOLD_CLOCK_UNCERTAINTY) [all_clocks]
}

if {[env_var_equals SKIP_CTS_REPAIR_TIMING 1]} {
  set endpoints [write_hold_endpoints [file join $::env(REPORTS_DIR) 4_hold_endpoints.tsv] \
    $::env(HOLD_SLACK_MARGIN)]
  puts "hold endpoints within $::env(HOLD_SLACK_MARGIN) before repair: $endpoints"
  set before [instance_count]
  repair_timing_helper
  detailed_placement
  puts "instances added by the repair after clock tree synthesis: [expr {[instance_count] - $before}]"
}

# hold repair past the flow's buffer limit
# A unit's inputs are launched 50 ps after the ideal clock edge while its
# flops and macros see the propagated tree, so nearly every input path needs
# hold buffers, more than the 20% of the instance count that one repair allows.
# A repair that still runs out of buffers is reported and left to the final
# timing report, which fails the layout.
set before [instance_count]
if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose} message]} {
  puts "hold repair after clock tree synthesis stopped: $message"
}
puts "instances added by the second hold repair: [expr {[instance_count] - $before}]"
detailed_placement
check_placement -verbose

# hold buffers by module
set counts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {(^|/)hold[0-9]+$} [$inst getName]]} {
    set module [$inst getModule]
    set module_name [expr {$module eq "NULL" ? "top" : [$module getName]}]
    dict incr counts $module_name
  }
}
set out [open [file join $::env(REPORTS_DIR) 4_hold_buffers.txt] w]
dict for {module_name count} $counts {
  puts $out "$module_name $count"
}
close $out
