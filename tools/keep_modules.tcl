# kept modules get no new ports from any later step
set_opt_config -keep_module_ports 1
