# level element of the build with priors: penalty table, penalty add with PED units -16 to 15,
# the narrow rule at level 2, and jobs without priors beside them

TESTS += search_pe_l0_prior
search_pe_l0_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l0_prior.top      := tb_level_pe
search_pe_l0_prior.seed     := 100
search_pe_l0_prior.params   := LEVEL=0 PRIOR_INPUT=1
search_pe_l0_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 0 --seed 100 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l1_prior
search_pe_l1_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l1_prior.top      := tb_level_pe
search_pe_l1_prior.seed     := 101
search_pe_l1_prior.params   := LEVEL=1 PRIOR_INPUT=1
search_pe_l1_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 1 --seed 101 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l2_prior
search_pe_l2_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l2_prior.top      := tb_level_pe
search_pe_l2_prior.seed     := 102
search_pe_l2_prior.params   := LEVEL=2 PRIOR_INPUT=1
search_pe_l2_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 2 --seed 102 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l3_prior
search_pe_l3_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l3_prior.top      := tb_level_pe
search_pe_l3_prior.seed     := 103
search_pe_l3_prior.params   := LEVEL=3 PRIOR_INPUT=1
search_pe_l3_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 3 --seed 103 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l4_prior
search_pe_l4_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l4_prior.top      := tb_level_pe
search_pe_l4_prior.seed     := 104
search_pe_l4_prior.params   := LEVEL=4 PRIOR_INPUT=1
search_pe_l4_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 4 --seed 104 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l5_prior
search_pe_l5_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l5_prior.top      := tb_level_pe
search_pe_l5_prior.seed     := 105
search_pe_l5_prior.params   := LEVEL=5 PRIOR_INPUT=1
search_pe_l5_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 5 --seed 105 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l6_prior
search_pe_l6_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l6_prior.top      := tb_level_pe
search_pe_l6_prior.seed     := 106
search_pe_l6_prior.params   := LEVEL=6 PRIOR_INPUT=1
search_pe_l6_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 6 --seed 106 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l7_prior
search_pe_l7_prior.f        := dv/search/level/tb_level_pe.f
search_pe_l7_prior.top      := tb_level_pe
search_pe_l7_prior.seed     := 107
search_pe_l7_prior.params   := LEVEL=7 PRIOR_INPUT=1
search_pe_l7_prior.gen      := python3 dv/search/element/gen_element_prior.py --level 7 --seed 107 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l2_prior_s2
search_pe_l2_prior_s2.f        := dv/search/level/tb_level_pe.f
search_pe_l2_prior_s2.top      := tb_level_pe
search_pe_l2_prior_s2.seed     := 120
search_pe_l2_prior_s2.params   := LEVEL=2 PRIOR_INPUT=1
search_pe_l2_prior_s2.gen      := python3 dv/search/element/gen_element_prior.py --level 2 --seed 120 --vectors 300 --out $(TEST_DIR)

TESTS += search_pe_l0_prior_q1024
search_pe_l0_prior_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l0_prior_q1024.top      := tb_level_pe
search_pe_l0_prior_q1024.seed     := 130
search_pe_l0_prior_q1024.params   := LEVEL=0 PRIOR_INPUT=1 QAM1024=1
search_pe_l0_prior_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 0 --seed 130 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l1_prior_q1024
search_pe_l1_prior_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l1_prior_q1024.top      := tb_level_pe
search_pe_l1_prior_q1024.seed     := 131
search_pe_l1_prior_q1024.params   := LEVEL=1 PRIOR_INPUT=1 QAM1024=1
search_pe_l1_prior_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 1 --seed 131 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l2_prior_q1024
search_pe_l2_prior_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l2_prior_q1024.top      := tb_level_pe
search_pe_l2_prior_q1024.seed     := 132
search_pe_l2_prior_q1024.params   := LEVEL=2 PRIOR_INPUT=1 QAM1024=1
search_pe_l2_prior_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 2 --seed 132 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l3_prior_q1024
search_pe_l3_prior_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l3_prior_q1024.top      := tb_level_pe
search_pe_l3_prior_q1024.seed     := 133
search_pe_l3_prior_q1024.params   := LEVEL=3 PRIOR_INPUT=1 QAM1024=1
search_pe_l3_prior_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 3 --seed 133 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l6_prior_q1024
search_pe_l6_prior_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l6_prior_q1024.top      := tb_level_pe
search_pe_l6_prior_q1024.seed     := 136
search_pe_l6_prior_q1024.params   := LEVEL=6 PRIOR_INPUT=1 QAM1024=1
search_pe_l6_prior_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 6 --seed 136 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l7_prior_q1024
search_pe_l7_prior_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l7_prior_q1024.top      := tb_level_pe
search_pe_l7_prior_q1024.seed     := 137
search_pe_l7_prior_q1024.params   := LEVEL=7 PRIOR_INPUT=1 QAM1024=1
search_pe_l7_prior_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 7 --seed 137 --vectors 300 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l2_prior_no_qam256
search_pe_l2_prior_no_qam256.f        := dv/search/level/tb_level_pe.f
search_pe_l2_prior_no_qam256.top      := tb_level_pe
search_pe_l2_prior_no_qam256.seed     := 142
search_pe_l2_prior_no_qam256.params   := LEVEL=2 PRIOR_INPUT=1 QAM256=0
search_pe_l2_prior_no_qam256.gen      := python3 dv/search/element/gen_element_prior.py --level 2 --seed 142 --vectors 300 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_pe_l3_prior_no_qam256
search_pe_l3_prior_no_qam256.f        := dv/search/level/tb_level_pe.f
search_pe_l3_prior_no_qam256.top      := tb_level_pe
search_pe_l3_prior_no_qam256.seed     := 143
search_pe_l3_prior_no_qam256.params   := LEVEL=3 PRIOR_INPUT=1 QAM256=0
search_pe_l3_prior_no_qam256.gen      := python3 dv/search/element/gen_element_prior.py --level 3 --seed 143 --vectors 300 --build QAM256=0 --out $(TEST_DIR)

TESTS += search_pe_l0_prior_l8
search_pe_l0_prior_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l0_prior_l8.top      := tb_level_pe
search_pe_l0_prior_l8.seed     := 150
search_pe_l0_prior_l8.params   := LEVEL=0 PRIOR_INPUT=1 LAYERS_MAX=8
search_pe_l0_prior_l8.gen      := python3 dv/search/element/gen_element_prior.py --level 0 --seed 150 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l2_prior_l8
search_pe_l2_prior_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l2_prior_l8.top      := tb_level_pe
search_pe_l2_prior_l8.seed     := 152
search_pe_l2_prior_l8.params   := LEVEL=2 PRIOR_INPUT=1 LAYERS_MAX=8
search_pe_l2_prior_l8.gen      := python3 dv/search/element/gen_element_prior.py --level 2 --seed 152 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l8_prior_l8
search_pe_l8_prior_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l8_prior_l8.top      := tb_level_pe
search_pe_l8_prior_l8.seed     := 158
search_pe_l8_prior_l8.params   := LEVEL=8 PRIOR_INPUT=1 LAYERS_MAX=8
search_pe_l8_prior_l8.gen      := python3 dv/search/element/gen_element_prior.py --level 8 --seed 158 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l9_prior_l8
search_pe_l9_prior_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l9_prior_l8.top      := tb_level_pe
search_pe_l9_prior_l8.seed     := 159
search_pe_l9_prior_l8.params   := LEVEL=9 PRIOR_INPUT=1 LAYERS_MAX=8
search_pe_l9_prior_l8.gen      := python3 dv/search/element/gen_element_prior.py --level 9 --seed 159 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l14_prior_l8
search_pe_l14_prior_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l14_prior_l8.top      := tb_level_pe
search_pe_l14_prior_l8.seed     := 164
search_pe_l14_prior_l8.params   := LEVEL=14 PRIOR_INPUT=1 LAYERS_MAX=8
search_pe_l14_prior_l8.gen      := python3 dv/search/element/gen_element_prior.py --level 14 --seed 164 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l15_prior_l8
search_pe_l15_prior_l8.f        := dv/search/level/tb_level_pe.f
search_pe_l15_prior_l8.top      := tb_level_pe
search_pe_l15_prior_l8.seed     := 165
search_pe_l15_prior_l8.params   := LEVEL=15 PRIOR_INPUT=1 LAYERS_MAX=8
search_pe_l15_prior_l8.gen      := python3 dv/search/element/gen_element_prior.py --level 15 --seed 165 --vectors 300 --build LAYERS_MAX=8 --out $(TEST_DIR)

TESTS += search_pe_l14_prior_l8_q1024
search_pe_l14_prior_l8_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l14_prior_l8_q1024.top      := tb_level_pe
search_pe_l14_prior_l8_q1024.seed     := 184
search_pe_l14_prior_l8_q1024.params   := LEVEL=14 PRIOR_INPUT=1 LAYERS_MAX=8 QAM1024=1
search_pe_l14_prior_l8_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 14 --seed 184 --vectors 300 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)

TESTS += search_pe_l15_prior_l8_q1024
search_pe_l15_prior_l8_q1024.f        := dv/search/level/tb_level_pe.f
search_pe_l15_prior_l8_q1024.top      := tb_level_pe
search_pe_l15_prior_l8_q1024.seed     := 185
search_pe_l15_prior_l8_q1024.params   := LEVEL=15 PRIOR_INPUT=1 LAYERS_MAX=8 QAM1024=1
search_pe_l15_prior_l8_q1024.gen      := python3 dv/search/element/gen_element_prior.py --level 15 --seed 185 --vectors 300 --build LAYERS_MAX=8 --build QAM1024=1 --out $(TEST_DIR)
