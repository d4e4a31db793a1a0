# level element, one test per level

TESTS += search_pe_l0
search_pe_l0.f        := dv/search/level/tb_level_pe.f
search_pe_l0.top      := tb_level_pe
search_pe_l0.seed     := 11
search_pe_l0.params   := LEVEL=0
search_pe_l0.gen      := python3 dv/search/level/gen_search.py pe --level 0 --seed 11 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l1
search_pe_l1.f        := dv/search/level/tb_level_pe.f
search_pe_l1.top      := tb_level_pe
search_pe_l1.seed     := 12
search_pe_l1.params   := LEVEL=1
search_pe_l1.gen      := python3 dv/search/level/gen_search.py pe --level 1 --seed 12 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l2
search_pe_l2.f        := dv/search/level/tb_level_pe.f
search_pe_l2.top      := tb_level_pe
search_pe_l2.seed     := 13
search_pe_l2.params   := LEVEL=2
search_pe_l2.gen      := python3 dv/search/level/gen_search.py pe --level 2 --seed 13 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l3
search_pe_l3.f        := dv/search/level/tb_level_pe.f
search_pe_l3.top      := tb_level_pe
search_pe_l3.seed     := 14
search_pe_l3.params   := LEVEL=3
search_pe_l3.gen      := python3 dv/search/level/gen_search.py pe --level 3 --seed 14 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l4
search_pe_l4.f        := dv/search/level/tb_level_pe.f
search_pe_l4.top      := tb_level_pe
search_pe_l4.seed     := 15
search_pe_l4.params   := LEVEL=4
search_pe_l4.gen      := python3 dv/search/level/gen_search.py pe --level 4 --seed 15 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l5
search_pe_l5.f        := dv/search/level/tb_level_pe.f
search_pe_l5.top      := tb_level_pe
search_pe_l5.seed     := 16
search_pe_l5.params   := LEVEL=5
search_pe_l5.gen      := python3 dv/search/level/gen_search.py pe --level 5 --seed 16 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l6
search_pe_l6.f        := dv/search/level/tb_level_pe.f
search_pe_l6.top      := tb_level_pe
search_pe_l6.seed     := 17
search_pe_l6.params   := LEVEL=6
search_pe_l6.gen      := python3 dv/search/level/gen_search.py pe --level 6 --seed 17 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l7
search_pe_l7.f        := dv/search/level/tb_level_pe.f
search_pe_l7.top      := tb_level_pe
search_pe_l7.seed     := 18
search_pe_l7.params   := LEVEL=7
search_pe_l7.gen      := python3 dv/search/level/gen_search.py pe --level 7 --seed 18 --vectors 300 --out $(TEST_DIR)

# search lane against the model's final list, with the latency at K=16

TESTS += search_lane_s21
search_lane_s21.f        := dv/search/level/tb_search_lane.f
search_lane_s21.top      := tb_search_lane
search_lane_s21.seed     := 21
search_lane_s21.params   := KMAX=32
search_lane_s21.gen      := python3 dv/search/level/gen_search.py lane --seed 21 --vectors 400 --out $(TEST_DIR)

TESTS += search_lane_s22
search_lane_s22.f        := dv/search/level/tb_search_lane.f
search_lane_s22.top      := tb_search_lane
search_lane_s22.seed     := 22
search_lane_s22.params   := KMAX=32
search_lane_s22.gen      := python3 dv/search/level/gen_search.py lane --seed 22 --vectors 400 --out $(TEST_DIR)

# the same units in the build without 256-QAM

TESTS += search_pe_l0_no_qam256
search_pe_l0_no_qam256.f        := dv/search/level/tb_level_pe.f
search_pe_l0_no_qam256.top      := tb_level_pe
search_pe_l0_no_qam256.seed     := 31
search_pe_l0_no_qam256.params   := LEVEL=0 QAM256=0
search_pe_l0_no_qam256.gen      := python3 dv/search/level/gen_search.py pe --level 0 --seed 31 --vectors 300 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_pe_l2_no_qam256
search_pe_l2_no_qam256.f        := dv/search/level/tb_level_pe.f
search_pe_l2_no_qam256.top      := tb_level_pe
search_pe_l2_no_qam256.seed     := 33
search_pe_l2_no_qam256.params   := LEVEL=2 QAM256=0
search_pe_l2_no_qam256.gen      := python3 dv/search/level/gen_search.py pe --level 2 --seed 33 --vectors 300 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_pe_l3_no_qam256
search_pe_l3_no_qam256.f        := dv/search/level/tb_level_pe.f
search_pe_l3_no_qam256.top      := tb_level_pe
search_pe_l3_no_qam256.seed     := 34
search_pe_l3_no_qam256.params   := LEVEL=3 QAM256=0
search_pe_l3_no_qam256.gen      := python3 dv/search/level/gen_search.py pe --level 3 --seed 34 --vectors 300 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_lane_no_qam256
search_lane_no_qam256.f        := dv/search/level/tb_search_lane.f
search_lane_no_qam256.top      := tb_search_lane
search_lane_no_qam256.seed     := 35
search_lane_no_qam256.params   := KMAX=32 QAM256=0
search_lane_no_qam256.gen      := python3 dv/search/level/gen_search.py lane --seed 35 --vectors 400 --build QAM256=0 --out $(TEST_DIR)

# the 1024-QAM build: 1024-QAM and mixed layers, PED units 0 to 15

TESTS += search_pe_l0_q1024
search_pe_l0_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l0_q1024.top      := tb_level_pe
search_pe_l0_q1024.seed     := 41
search_pe_l0_q1024.params   := LEVEL=0 QAM1024=1
search_pe_l0_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 0 --seed 41 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l1_q1024
search_pe_l1_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l1_q1024.top      := tb_level_pe
search_pe_l1_q1024.seed     := 42
search_pe_l1_q1024.params   := LEVEL=1 QAM1024=1
search_pe_l1_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 1 --seed 42 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l2_q1024
search_pe_l2_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l2_q1024.top      := tb_level_pe
search_pe_l2_q1024.seed     := 43
search_pe_l2_q1024.params   := LEVEL=2 QAM1024=1
search_pe_l2_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 2 --seed 43 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l3_q1024
search_pe_l3_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l3_q1024.top      := tb_level_pe
search_pe_l3_q1024.seed     := 44
search_pe_l3_q1024.params   := LEVEL=3 QAM1024=1
search_pe_l3_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 3 --seed 44 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l6_q1024
search_pe_l6_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l6_q1024.top      := tb_level_pe
search_pe_l6_q1024.seed     := 47
search_pe_l6_q1024.params   := LEVEL=6 QAM1024=1
search_pe_l6_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 6 --seed 47 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l7_q1024
search_pe_l7_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l7_q1024.top      := tb_level_pe
search_pe_l7_q1024.seed     := 48
search_pe_l7_q1024.params   := LEVEL=7 QAM1024=1
search_pe_l7_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 7 --seed 48 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_lane_q1024
search_lane_q1024.f        := dv/search/level/tb_search_lane.f
search_lane_q1024.top      := tb_search_lane
search_lane_q1024.seed     := 51
search_lane_q1024.params   := KMAX=32 QAM1024=1
search_lane_q1024.gen      := python3 dv/search/level/gen_search.py lane --seed 51 --vectors 400 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_lane_q1024_s52
search_lane_q1024_s52.f        := dv/search/level/tb_search_lane.f
search_lane_q1024_s52.top      := tb_search_lane
search_lane_q1024_s52.seed     := 52
search_lane_q1024_s52.params   := KMAX=32 QAM1024=1
search_lane_q1024_s52.gen      := python3 dv/search/level/gen_search.py lane --seed 52 --vectors 400 --build QAM1024=1 --out $(TEST_DIR)

# the 8-layer build: elements of levels 0, 2, 8, 9, 14 and 15, then the lane with mixed layer
# counts, at full rate at K=3 and K=4, and with 1024-QAM

TESTS += search_pe_l0_l8
search_pe_l0_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l0_l8.top      := tb_level_pe
search_pe_l0_l8.seed     := 61
search_pe_l0_l8.params   := LEVEL=0 LAYERS_MAX=8
search_pe_l0_l8.gen      := python3 dv/search/level/gen_search.py pe --level 0 --seed 61 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l2_l8
search_pe_l2_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l2_l8.top      := tb_level_pe
search_pe_l2_l8.seed     := 62
search_pe_l2_l8.params   := LEVEL=2 LAYERS_MAX=8
search_pe_l2_l8.gen      := python3 dv/search/level/gen_search.py pe --level 2 --seed 62 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l8_l8
search_pe_l8_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l8_l8.top      := tb_level_pe
search_pe_l8_l8.seed     := 63
search_pe_l8_l8.params   := LEVEL=8 LAYERS_MAX=8
search_pe_l8_l8.gen      := python3 dv/search/level/gen_search.py pe --level 8 --seed 63 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l9_l8
search_pe_l9_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l9_l8.top      := tb_level_pe
search_pe_l9_l8.seed     := 64
search_pe_l9_l8.params   := LEVEL=9 LAYERS_MAX=8
search_pe_l9_l8.gen      := python3 dv/search/level/gen_search.py pe --level 9 --seed 64 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l14_l8
search_pe_l14_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l14_l8.top      := tb_level_pe
search_pe_l14_l8.seed     := 65
search_pe_l14_l8.params   := LEVEL=14 LAYERS_MAX=8
search_pe_l14_l8.gen      := python3 dv/search/level/gen_search.py pe --level 14 --seed 65 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l15_l8
search_pe_l15_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l15_l8.top      := tb_level_pe
search_pe_l15_l8.seed     := 66
search_pe_l15_l8.params   := LEVEL=15 LAYERS_MAX=8
search_pe_l15_l8.gen      := python3 dv/search/level/gen_search.py pe --level 15 --seed 66 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l12_l8_no_qam256
search_pe_l12_l8_no_qam256.f        := dv/search/level/tb_level_pe.f
search_pe_l12_l8_no_qam256.top      := tb_level_pe
search_pe_l12_l8_no_qam256.seed     := 67
search_pe_l12_l8_no_qam256.params   := LEVEL=12 LAYERS_MAX=8 QAM256=0
search_pe_l12_l8_no_qam256.gen      := python3 dv/search/level/gen_search.py pe --level 12 --seed 67 --vectors 300 --build LAYERS_MAX=8 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_pe_l14_l8_q1024
search_pe_l14_l8_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l14_l8_q1024.top      := tb_level_pe
search_pe_l14_l8_q1024.seed     := 68
search_pe_l14_l8_q1024.params   := LEVEL=14 LAYERS_MAX=8 QAM1024=1
search_pe_l14_l8_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 14 --seed 68 --vectors 300 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l15_l8_q1024
search_pe_l15_l8_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l15_l8_q1024.top      := tb_level_pe
search_pe_l15_l8_q1024.seed     := 69
search_pe_l15_l8_q1024.params   := LEVEL=15 LAYERS_MAX=8 QAM1024=1
search_pe_l15_l8_q1024.gen      := python3 dv/search/level/gen_search.py pe --level 15 --seed 69 --vectors 300 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_lane_l8_s71
search_lane_l8_s71.f        := dv/search/level/tb_search_lane.f
search_lane_l8_s71.top      := tb_search_lane
search_lane_l8_s71.seed     := 71
search_lane_l8_s71.params   := KMAX=32 LAYERS_MAX=8
search_lane_l8_s71.gen      := python3 dv/search/level/gen_search.py lane --seed 71 --vectors 400 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_l8_s72
search_lane_l8_s72.f        := dv/search/level/tb_search_lane.f
search_lane_l8_s72.top      := tb_search_lane
search_lane_l8_s72.seed     := 72
search_lane_l8_s72.params   := KMAX=32 LAYERS_MAX=8
search_lane_l8_s72.gen      := python3 dv/search/level/gen_search.py lane --seed 72 --vectors 400 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_l8_k3
search_lane_l8_k3.f        := dv/search/level/tb_search_lane.f
search_lane_l8_k3.top      := tb_search_lane
search_lane_l8_k3.seed     := 73
search_lane_l8_k3.params   := KMAX=32 LAYERS_MAX=8
search_lane_l8_k3.gen      := python3 dv/search/level/gen_search.py lane --seed 73 --vectors 300 --k 3 --full-rate --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_l8_k4
search_lane_l8_k4.f        := dv/search/level/tb_search_lane.f
search_lane_l8_k4.top      := tb_search_lane
search_lane_l8_k4.seed     := 74
search_lane_l8_k4.params   := KMAX=32 LAYERS_MAX=8
search_lane_l8_k4.gen      := python3 dv/search/level/gen_search.py lane --seed 74 --vectors 300 --k 4 --full-rate --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_l8_no_qam256
search_lane_l8_no_qam256.f        := dv/search/level/tb_search_lane.f
search_lane_l8_no_qam256.top      := tb_search_lane
search_lane_l8_no_qam256.seed     := 75
search_lane_l8_no_qam256.params   := KMAX=32 LAYERS_MAX=8 QAM256=0
search_lane_l8_no_qam256.gen      := python3 dv/search/level/gen_search.py lane --seed 75 --vectors 300 --build LAYERS_MAX=8 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_lane_l8_q1024
search_lane_l8_q1024.f        := dv/search/level/tb_search_lane.f
search_lane_l8_q1024.top      := tb_search_lane
search_lane_l8_q1024.seed     := 76
search_lane_l8_q1024.params   := KMAX=32 LAYERS_MAX=8 QAM1024=1
search_lane_l8_q1024.gen      := python3 dv/search/level/gen_search.py lane --seed 76 --vectors 400 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_lane_l8_q1024_k4
search_lane_l8_q1024_k4.f        := dv/search/level/tb_search_lane.f
search_lane_l8_q1024_k4.top      := tb_search_lane
search_lane_l8_q1024_k4.seed     := 77
search_lane_l8_q1024_k4.params   := KMAX=32 LAYERS_MAX=8 QAM1024=1
search_lane_l8_q1024_k4.gen      := python3 dv/search/level/gen_search.py lane --seed 77 --vectors 300 --k 4 --full-rate --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

# noise-free vectors whose cancelled observation needs the widened z
TESTS += search_lane_l8_correlated
search_lane_l8_correlated.f        := dv/search/level/tb_search_lane.f
search_lane_l8_correlated.top      := tb_search_lane
search_lane_l8_correlated.seed     := 78
search_lane_l8_correlated.params   := KMAX=32 LAYERS_MAX=8
search_lane_l8_correlated.gen      := python3 dv/search/level/gen_search.py lane --seed 78 --vectors 100 --correlated --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_l8_q1024_correlated
search_lane_l8_q1024_correlated.f        := dv/search/level/tb_search_lane.f
search_lane_l8_q1024_correlated.top      := tb_search_lane
search_lane_l8_q1024_correlated.seed     := 79
search_lane_l8_q1024_correlated.params   := KMAX=32 LAYERS_MAX=8 QAM1024=1
search_lane_l8_q1024_correlated.gen      := python3 dv/search/level/gen_search.py lane --seed 79 --vectors 100 --correlated --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

# jobs of 1 to 4 layers in the 8-layer build against the default build's model
TESTS += search_lane_l8_up_to_4
search_lane_l8_up_to_4.f        := dv/search/level/tb_search_lane.f
search_lane_l8_up_to_4.top      := tb_search_lane
search_lane_l8_up_to_4.seed     := 80
search_lane_l8_up_to_4.params   := KMAX=32 LAYERS_MAX=8
search_lane_l8_up_to_4.gen      := python3 dv/search/level/gen_search.py lane --seed 80 --vectors 300 --up-to-4 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_l8_q1024_up_to_4
search_lane_l8_q1024_up_to_4.f        := dv/search/level/tb_search_lane.f
search_lane_l8_q1024_up_to_4.top      := tb_search_lane
search_lane_l8_q1024_up_to_4.seed     := 81
search_lane_l8_q1024_up_to_4.params   := KMAX=32 LAYERS_MAX=8 QAM1024=1
search_lane_l8_q1024_up_to_4.gen      := python3 dv/search/level/gen_search.py lane --seed 81 --vectors 300 --up-to-4 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

# the prior build: the lane against a search with priors written from the specification, at
# full rate at K=3 and K=4, and with the other build options
TESTS += search_lane_prior_s121
search_lane_prior_s121.f        := dv/search/level/tb_search_lane.f
search_lane_prior_s121.top      := tb_search_lane
search_lane_prior_s121.seed     := 121
search_lane_prior_s121.params   := KMAX=32 PRIOR_INPUT=1
search_lane_prior_s121.gen      := python3 dv/search/level/gen_prior_lane.py --seed 121 --vectors 400 --out $(TEST_DIR)

TESTS += search_lane_prior_s122
search_lane_prior_s122.f        := dv/search/level/tb_search_lane.f
search_lane_prior_s122.top      := tb_search_lane
search_lane_prior_s122.seed     := 122
search_lane_prior_s122.params   := KMAX=32 PRIOR_INPUT=1
search_lane_prior_s122.gen      := python3 dv/search/level/gen_prior_lane.py --seed 122 --vectors 400 --out $(TEST_DIR)

TESTS += search_lane_prior_k3
search_lane_prior_k3.f        := dv/search/level/tb_search_lane.f
search_lane_prior_k3.top      := tb_search_lane
search_lane_prior_k3.seed     := 123
search_lane_prior_k3.params   := KMAX=32 PRIOR_INPUT=1
search_lane_prior_k3.gen      := python3 dv/search/level/gen_prior_lane.py --seed 123 --vectors 300 --k 3 --full-rate --out $(TEST_DIR)

TESTS += search_lane_prior_k4
search_lane_prior_k4.f        := dv/search/level/tb_search_lane.f
search_lane_prior_k4.top      := tb_search_lane
search_lane_prior_k4.seed     := 124
search_lane_prior_k4.params   := KMAX=32 PRIOR_INPUT=1
search_lane_prior_k4.gen      := python3 dv/search/level/gen_prior_lane.py --seed 124 --vectors 300 --k 4 --full-rate --out $(TEST_DIR)

TESTS += search_lane_prior_no_qam256
search_lane_prior_no_qam256.f        := dv/search/level/tb_search_lane.f
search_lane_prior_no_qam256.top      := tb_search_lane
search_lane_prior_no_qam256.seed     := 125
search_lane_prior_no_qam256.params   := KMAX=32 PRIOR_INPUT=1 QAM256=0
search_lane_prior_no_qam256.gen      := python3 dv/search/level/gen_prior_lane.py --seed 125 --vectors 300 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_lane_prior_q1024
search_lane_prior_q1024.f        := dv/search/level/tb_search_lane.f
search_lane_prior_q1024.top      := tb_search_lane
search_lane_prior_q1024.seed     := 126
search_lane_prior_q1024.params   := KMAX=32 PRIOR_INPUT=1 QAM1024=1
search_lane_prior_q1024.gen      := python3 dv/search/level/gen_prior_lane.py --seed 126 --vectors 400 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_lane_prior_l8
search_lane_prior_l8.f        := dv/search/level/tb_search_lane.f
search_lane_prior_l8.top      := tb_search_lane
search_lane_prior_l8.seed     := 127
search_lane_prior_l8.params   := KMAX=32 PRIOR_INPUT=1 LAYERS_MAX=8
search_lane_prior_l8.gen      := python3 dv/search/level/gen_prior_lane.py --seed 127 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_prior_l8_k4
search_lane_prior_l8_k4.f        := dv/search/level/tb_search_lane.f
search_lane_prior_l8_k4.top      := tb_search_lane
search_lane_prior_l8_k4.seed     := 128
search_lane_prior_l8_k4.params   := KMAX=32 PRIOR_INPUT=1 LAYERS_MAX=8
search_lane_prior_l8_k4.gen      := python3 dv/search/level/gen_prior_lane.py --seed 128 --vectors 300 --k 4 --full-rate --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_lane_prior_l8_q1024
search_lane_prior_l8_q1024.f        := dv/search/level/tb_search_lane.f
search_lane_prior_l8_q1024.top      := tb_search_lane
search_lane_prior_l8_q1024.seed     := 129
search_lane_prior_l8_q1024.params   := KMAX=32 PRIOR_INPUT=1 LAYERS_MAX=8 QAM1024=1
search_lane_prior_l8_q1024.gen      := python3 dv/search/level/gen_prior_lane.py --seed 129 --vectors 300 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

# jobs of 2 layers with a QPSK top layer at K of 8 and more, where level 2 of a prior job keeps
# the 2 best of 4 children by their penalized PEDs
TESTS += search_lane_prior_narrow
search_lane_prior_narrow.f        := dv/search/level/tb_search_lane.f
search_lane_prior_narrow.top      := tb_search_lane
search_lane_prior_narrow.seed     := 130
search_lane_prior_narrow.params   := KMAX=32 PRIOR_INPUT=1
search_lane_prior_narrow.gen      := python3 dv/search/level/gen_prior_lane.py --seed 130 --vectors 300 --narrow --out $(TEST_DIR)
