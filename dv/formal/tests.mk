# proof harnesses under random traffic
TESTS += formal_sim_reorder
formal_sim_reorder.f    := dv/formal/reorder/tb_reorder.f
formal_sim_reorder.top  := tb_reorder
formal_sim_reorder.seed := 301

TESTS += formal_sim_reorder_small
formal_sim_reorder_small.f      := dv/formal/reorder/tb_reorder.f
formal_sim_reorder_small.top    := tb_reorder
formal_sim_reorder_small.seed   := 302
formal_sim_reorder_small.params := DEPTH=2 LANE_LATENCY=4 READY_GAP=3

TESTS += formal_sim_config
formal_sim_config.f    := dv/formal/config/tb_config.f
formal_sim_config.top  := tb_config
formal_sim_config.seed := 311
