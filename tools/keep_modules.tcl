# kept modules get no new ports from any later step
set_opt_config -keep_module_ports 1

# logic that drives an output of a kept module stays, also where its
# neighbour leaves that output unread, so every module still matches its RTL
# at all of its ports (the floorplan step calls this before any other step)
rename eliminate_dead_logic eliminate_dead_logic_unkept
proc eliminate_dead_logic {args} {
  puts "eliminate_dead_logic skipped: kept modules keep the logic behind their outputs"
}
