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

# a-priori input build: ped_unit, ped_down and the prior weight stored with every group
TESTS += front_store_prior
front_store_prior.f      := dv/front/tb_matrix_store.f
front_store_prior.top    := tb_matrix_store
front_store_prior.seed   := 12
front_store_prior.params := PRIOR_INPUT=1

TESTS += front_store_prior_q1024
front_store_prior_q1024.f      := dv/front/tb_matrix_store.f
front_store_prior_q1024.top    := tb_matrix_store
front_store_prior_q1024.seed   := 13
front_store_prior_q1024.params := PRIOR_INPUT=1 QAM1024=1

TESTS += front_store_prior_l8
front_store_prior_l8.f      := dv/front/tb_matrix_store.f
front_store_prior_l8.top    := tb_matrix_store
front_store_prior_l8.seed   := 14
front_store_prior_l8.params := PRIOR_INPUT=1 LAYERS_MAX=8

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

# one lane, whose stage enable at K above 12 holds samples while two vectors are queued
TESTS += front_rotate_stall_one_lane
front_rotate_stall_one_lane.f        := dv/front/tb_rotate.f
front_rotate_stall_one_lane.top      := tb_rotate
front_rotate_stall_one_lane.seed     := 35
front_rotate_stall_one_lane.params   := NUM_LANES=1
front_rotate_stall_one_lane.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 137
front_rotate_stall_one_lane.plusargs := +valid_pct=60 +ready_pct=25 +reset_at=400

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

# a-priori input build: framing of both streams, either one the slower, and the mapper
TESTS += front_rotate_prior
front_rotate_prior.f        := dv/front/tb_rotate.f
front_rotate_prior.top      := tb_rotate
front_rotate_prior.seed     := 17
front_rotate_prior.params   := PRIOR_INPUT=1
front_rotate_prior.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 60 --seed 61 --prior
front_rotate_prior.plusargs := +valid_pct=90 +prior_valid_pct=90 +ready_pct=80

TESTS += front_rotate_prior_slow
front_rotate_prior_slow.f        := dv/front/tb_rotate.f
front_rotate_prior_slow.top      := tb_rotate
front_rotate_prior_slow.seed     := 18
front_rotate_prior_slow.params   := PRIOR_INPUT=1
front_rotate_prior_slow.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 67 --prior
front_rotate_prior_slow.plusargs := +valid_pct=95 +prior_valid_pct=20 +ready_pct=90

TESTS += front_rotate_prior_fast
front_rotate_prior_fast.f        := dv/front/tb_rotate.f
front_rotate_prior_fast.top      := tb_rotate
front_rotate_prior_fast.seed     := 19
front_rotate_prior_fast.params   := PRIOR_INPUT=1
front_rotate_prior_fast.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 71 --prior
front_rotate_prior_fast.plusargs := +valid_pct=20 +prior_valid_pct=100 +ready_pct=60 +reset_at=300

TESTS += front_rotate_prior_short
front_rotate_prior_short.f        := dv/front/tb_rotate.f
front_rotate_prior_short.top      := tb_rotate
front_rotate_prior_short.seed     := 20
front_rotate_prior_short.params   := PRIOR_INPUT=1
front_rotate_prior_short.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario short --jobs 120 --seed 73 --prior
front_rotate_prior_short.plusargs := +valid_pct=100 +prior_valid_pct=100 +ready_pct=100

TESTS += front_rotate_prior_edge
front_rotate_prior_edge.f        := dv/front/tb_rotate.f
front_rotate_prior_edge.top      := tb_rotate
front_rotate_prior_edge.seed     := 21
front_rotate_prior_edge.params   := PRIOR_INPUT=1
front_rotate_prior_edge.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 30 --seed 79 --prior
front_rotate_prior_edge.plusargs := +valid_pct=90 +prior_valid_pct=70 +ready_pct=80

# the default build's first vector leaves 9 cycles after its sample, and the prior mapper adds none
TESTS += front_rotate_prior_rate
front_rotate_prior_rate.f        := dv/front/tb_rotate.f
front_rotate_prior_rate.top      := tb_rotate
front_rotate_prior_rate.seed     := 22
front_rotate_prior_rate.params   := PRIOR_INPUT=1
front_rotate_prior_rate.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario rate --jobs 6 --seed 23 --prior
front_rotate_prior_rate.plusargs := +valid_pct=100 +prior_valid_pct=100 +ready_pct=100 +check_rate +first_latency=9

TESTS += front_rotate_prior_llr4
front_rotate_prior_llr4.f        := dv/front/tb_rotate.f
front_rotate_prior_llr4.top      := tb_rotate
front_rotate_prior_llr4.seed     := 23
front_rotate_prior_llr4.params   := PRIOR_INPUT=1 LLR_W=4
front_rotate_prior_llr4.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 40 --seed 83 --prior --llr-w 4
front_rotate_prior_llr4.plusargs := +valid_pct=80 +prior_valid_pct=60 +ready_pct=70

TESTS += front_rotate_prior_q1024
front_rotate_prior_q1024.f        := dv/front/tb_rotate.f
front_rotate_prior_q1024.top      := tb_rotate
front_rotate_prior_q1024.seed     := 24
front_rotate_prior_q1024.params   := PRIOR_INPUT=1 QAM1024=1
front_rotate_prior_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 50 --seed 89 --prior --qam1024
front_rotate_prior_q1024.plusargs := +valid_pct=90 +prior_valid_pct=50 +ready_pct=80

TESTS += front_rotate_prior_edge_q1024
front_rotate_prior_edge_q1024.f        := dv/front/tb_rotate.f
front_rotate_prior_edge_q1024.top      := tb_rotate
front_rotate_prior_edge_q1024.seed     := 25
front_rotate_prior_edge_q1024.params   := PRIOR_INPUT=1 QAM1024=1
front_rotate_prior_edge_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 30 --seed 97 --prior --qam1024
front_rotate_prior_edge_q1024.plusargs := +valid_pct=60 +prior_valid_pct=90 +ready_pct=80

TESTS += front_rotate_prior_l8
front_rotate_prior_l8.f        := dv/front/tb_rotate.f
front_rotate_prior_l8.top      := tb_rotate
front_rotate_prior_l8.seed     := 26
front_rotate_prior_l8.params   := PRIOR_INPUT=1 LAYERS_MAX=8
front_rotate_prior_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario mixed --jobs 50 --seed 101 --prior --layers-max 8
front_rotate_prior_l8.plusargs := +valid_pct=50 +prior_valid_pct=90 +ready_pct=80 +reset_at=250

TESTS += front_rotate_prior_rate_l8
front_rotate_prior_rate_l8.f        := dv/front/tb_rotate.f
front_rotate_prior_rate_l8.top      := tb_rotate
front_rotate_prior_rate_l8.seed     := 27
front_rotate_prior_rate_l8.params   := PRIOR_INPUT=1 LAYERS_MAX=8
front_rotate_prior_rate_l8.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario rate --jobs 6 --seed 43 --prior --layers-max 8
front_rotate_prior_rate_l8.plusargs := +valid_pct=100 +prior_valid_pct=100 +ready_pct=100 +check_rate +first_latency=9

TESTS += front_rotate_prior_l8_q1024
front_rotate_prior_l8_q1024.f        := dv/front/tb_rotate.f
front_rotate_prior_l8_q1024.top      := tb_rotate
front_rotate_prior_l8_q1024.seed     := 28
front_rotate_prior_l8_q1024.params   := PRIOR_INPUT=1 QAM1024=1 LAYERS_MAX=8
front_rotate_prior_l8_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario edge --jobs 40 --seed 103 --prior --qam1024 --layers-max 8
front_rotate_prior_l8_q1024.plusargs := +valid_pct=90 +prior_valid_pct=90 +ready_pct=50

TESTS += front_rotate_prior_rate_l8_q1024
front_rotate_prior_rate_l8_q1024.f        := dv/front/tb_rotate.f
front_rotate_prior_rate_l8_q1024.top      := tb_rotate
front_rotate_prior_rate_l8_q1024.seed     := 29
front_rotate_prior_rate_l8_q1024.params   := PRIOR_INPUT=1 QAM1024=1 LAYERS_MAX=8
front_rotate_prior_rate_l8_q1024.gen       = python3 dv/front/gen_rotate.py --out $(TEST_DIR) --scenario rate --jobs 6 --seed 59 --prior --qam1024 --layers-max 8
front_rotate_prior_rate_l8_q1024.plusargs := +valid_pct=100 +prior_valid_pct=100 +ready_pct=100 +check_rate +first_latency=9

# prior mapper alone, one RE every 2 cycles with random gaps
TESTS += front_prior_map
front_prior_map.f    := dv/front/tb_prior_map.f
front_prior_map.top := tb_prior_map
front_prior_map.seed := 30
front_prior_map.gen  = python3 dv/front/gen_prior_map.py --out $(TEST_DIR) --jobs 400 --seed 107

TESTS += front_prior_map_q1024
front_prior_map_q1024.f      := dv/front/tb_prior_map.f
front_prior_map_q1024.top    := tb_prior_map
front_prior_map_q1024.seed   := 31
front_prior_map_q1024.params := QAM1024=1
front_prior_map_q1024.gen     = python3 dv/front/gen_prior_map.py --out $(TEST_DIR) --jobs 400 --seed 109 --qam1024

TESTS += front_prior_map_l8
front_prior_map_l8.f      := dv/front/tb_prior_map.f
front_prior_map_l8.top    := tb_prior_map
front_prior_map_l8.seed   := 32
front_prior_map_l8.params := LAYERS_MAX=8
front_prior_map_l8.gen     = python3 dv/front/gen_prior_map.py --out $(TEST_DIR) --jobs 400 --seed 113 --layers-max 8

TESTS += front_prior_map_l8_q1024
front_prior_map_l8_q1024.f      := dv/front/tb_prior_map.f
front_prior_map_l8_q1024.top    := tb_prior_map
front_prior_map_l8_q1024.seed   := 33
front_prior_map_l8_q1024.params := QAM1024=1 LAYERS_MAX=8
front_prior_map_l8_q1024.gen     = python3 dv/front/gen_prior_map.py --out $(TEST_DIR) --jobs 400 --seed 127 --qam1024 --layers-max 8

TESTS += front_prior_map_llr4
front_prior_map_llr4.f      := dv/front/tb_prior_map.f
front_prior_map_llr4.top    := tb_prior_map
front_prior_map_llr4.seed   := 34
front_prior_map_llr4.params := LLR_W=4
front_prior_map_llr4.gen     = python3 dv/front/gen_prior_map.py --out $(TEST_DIR) --jobs 400 --seed 131 --llr-w 4
