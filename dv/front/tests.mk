TESTS += front_store
front_store.f        := dv/front/tb_matrix_store.f
front_store.top      := tb_matrix_store
front_store.seed     := 1

TESTS += front_store_q1024
front_store_q1024.f      := dv/front/tb_matrix_store.f
front_store_q1024.top    := tb_matrix_store
front_store_q1024.seed   := 4
front_store_q1024.params := QAM1024=1

TESTS += front_store_l8
front_store_l8.f      := dv/front/tb_matrix_store.f
front_store_l8.top    := tb_matrix_store
front_store_l8.seed   := 8
front_store_l8.params := LAYERS_MAX=8

TESTS += front_store_l8_q1024
front_store_l8_q1024.f      := dv/front/tb_matrix_store.f
front_store_l8_q1024.top    := tb_matrix_store
front_store_l8_q1024.seed   := 9
front_store_l8_q1024.params := QAM1024=1 LAYERS_MAX=8

TESTS += front_ingest
front_ingest.f       := dv/front/tb_chan_ingest.f
front_ingest.top     := tb_chan_ingest
front_ingest.seed    := 1

TESTS += front_ingest_layers8
front_ingest_layers8.f      := dv/front/tb_chan_ingest.f
front_ingest_layers8.top    := tb_chan_ingest
front_ingest_layers8.seed   := 2
front_ingest_layers8.params := LAYERS_MAX=8

# generator commands are deferred so that TEST_DIR names the running test
TESTS += front_rotate
front_rotate.f        := dv/front/tb_rotate.f
front_rotate.top      := tb_rotate
front_rotate.seed     := 1
front_rotate.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 60 --seed 3
front_rotate.plusargs := +valid_pct=90 +ready_pct=80

TESTS += front_rotate_stall
front_rotate_stall.f        := dv/front/tb_rotate.f
front_rotate_stall.top      := tb_rotate
front_rotate_stall.seed     := 2
front_rotate_stall.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 11
front_rotate_stall.plusargs := +valid_pct=60 +ready_pct=25 +reset_at=400

TESTS += front_rotate_short
front_rotate_short.f        := dv/front/tb_rotate.f
front_rotate_short.top      := tb_rotate
front_rotate_short.seed     := 3
front_rotate_short.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario short --jobs 120 --seed 5
front_rotate_short.plusargs := +valid_pct=100 +ready_pct=100

TESTS += front_rotate_edge
front_rotate_edge.f        := dv/front/tb_rotate.f
front_rotate_edge.top      := tb_rotate
front_rotate_edge.seed     := 4
front_rotate_edge.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 30 --seed 7
front_rotate_edge.plusargs := +valid_pct=90 +ready_pct=80

TESTS += front_rotate_q1024
front_rotate_q1024.f        := dv/front/tb_rotate.f
front_rotate_q1024.top      := tb_rotate
front_rotate_q1024.seed     := 5
front_rotate_q1024.params   := QAM1024=1
front_rotate_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 60 --seed 13 --qam1024
front_rotate_q1024.plusargs := +valid_pct=90 +ready_pct=80

TESTS += front_rotate_stall_q1024
front_rotate_stall_q1024.f        := dv/front/tb_rotate.f
front_rotate_stall_q1024.top      := tb_rotate
front_rotate_stall_q1024.seed     := 6
front_rotate_stall_q1024.params   := QAM1024=1
front_rotate_stall_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 17 --qam1024
front_rotate_stall_q1024.plusargs := +valid_pct=60 +ready_pct=25 +reset_at=400

TESTS += front_rotate_short_q1024
front_rotate_short_q1024.f        := dv/front/tb_rotate.f
front_rotate_short_q1024.top      := tb_rotate
front_rotate_short_q1024.seed     := 7
front_rotate_short_q1024.params   := QAM1024=1
front_rotate_short_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario short --jobs 120 --seed 19 --qam1024
front_rotate_short_q1024.plusargs := +valid_pct=100 +ready_pct=100

TESTS += front_rotate_rate
front_rotate_rate.f        := dv/front/tb_rotate.f
front_rotate_rate.top      := tb_rotate
front_rotate_rate.seed     := 8
front_rotate_rate.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario rate --jobs 6 --seed 23
front_rotate_rate.plusargs := +valid_pct=100 +ready_pct=100 +check_rate

TESTS += front_rotate_l8
front_rotate_l8.f        := dv/front/tb_rotate.f
front_rotate_l8.top      := tb_rotate
front_rotate_l8.seed     := 9
front_rotate_l8.params   := LAYERS_MAX=8
front_rotate_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 60 --seed 29 --layers-max 8
front_rotate_l8.plusargs := +valid_pct=90 +ready_pct=80

TESTS += front_rotate_stall_l8
front_rotate_stall_l8.f        := dv/front/tb_rotate.f
front_rotate_stall_l8.top      := tb_rotate
front_rotate_stall_l8.seed     := 10
front_rotate_stall_l8.params   := LAYERS_MAX=8
front_rotate_stall_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 31 --layers-max 8
front_rotate_stall_l8.plusargs := +valid_pct=60 +ready_pct=25 +reset_at=400

TESTS += front_rotate_short_l8
front_rotate_short_l8.f        := dv/front/tb_rotate.f
front_rotate_short_l8.top      := tb_rotate
front_rotate_short_l8.seed     := 11
front_rotate_short_l8.params   := LAYERS_MAX=8
front_rotate_short_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario short --jobs 120 --seed 37 --layers-max 8
front_rotate_short_l8.plusargs := +valid_pct=100 +ready_pct=100

TESTS += front_rotate_edge_l8
front_rotate_edge_l8.f        := dv/front/tb_rotate.f
front_rotate_edge_l8.top      := tb_rotate
front_rotate_edge_l8.seed     := 12
front_rotate_edge_l8.params   := LAYERS_MAX=8
front_rotate_edge_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 30 --seed 41 --layers-max 8
front_rotate_edge_l8.plusargs := +valid_pct=90 +ready_pct=80

TESTS += front_rotate_rate_l8
front_rotate_rate_l8.f        := dv/front/tb_rotate.f
front_rotate_rate_l8.top      := tb_rotate
front_rotate_rate_l8.seed     := 13
front_rotate_rate_l8.params   := LAYERS_MAX=8
front_rotate_rate_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario rate --jobs 6 --seed 43 --layers-max 8
front_rotate_rate_l8.plusargs := +valid_pct=100 +ready_pct=100 +check_rate

TESTS += front_rotate_l8_q1024
front_rotate_l8_q1024.f        := dv/front/tb_rotate.f
front_rotate_l8_q1024.top      := tb_rotate
front_rotate_l8_q1024.seed     := 14
front_rotate_l8_q1024.params   := QAM1024=1 LAYERS_MAX=8
front_rotate_l8_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 60 --seed 47 --qam1024 --layers-max 8
front_rotate_l8_q1024.plusargs := +valid_pct=90 +ready_pct=80

TESTS += front_rotate_stall_l8_q1024
front_rotate_stall_l8_q1024.f        := dv/front/tb_rotate.f
front_rotate_stall_l8_q1024.top      := tb_rotate
front_rotate_stall_l8_q1024.seed     := 15
front_rotate_stall_l8_q1024.params   := QAM1024=1 LAYERS_MAX=8
front_rotate_stall_l8_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 53 --qam1024 --layers-max 8
front_rotate_stall_l8_q1024.plusargs := +valid_pct=60 +ready_pct=25 +reset_at=400

TESTS += front_rotate_rate_l8_q1024
front_rotate_rate_l8_q1024.f        := dv/front/tb_rotate.f
front_rotate_rate_l8_q1024.top      := tb_rotate
front_rotate_rate_l8_q1024.seed     := 16
front_rotate_rate_l8_q1024.params   := QAM1024=1 LAYERS_MAX=8
front_rotate_rate_l8_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario rate --jobs 6 --seed 59 --qam1024 --layers-max 8
front_rotate_rate_l8_q1024.plusargs := +valid_pct=100 +ready_pct=100 +check_rate
