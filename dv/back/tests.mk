# llr generator against the reference model
TESTS += back_llr_gen
back_llr_gen.f    := dv/back/tb_llr_gen.f
back_llr_gen.top  := tb_llr_gen
back_llr_gen.seed := 101
back_llr_gen.gen  := python3 dv/back/gen_llr_vectors.py --seed 101 --llr-w 8 --soft 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_w4
back_llr_gen_w4.f      := dv/back/tb_llr_gen.f
back_llr_gen_w4.top    := tb_llr_gen
back_llr_gen_w4.seed   := 102
back_llr_gen_w4.params := LLR_W=4
back_llr_gen_w4.gen    := python3 dv/back/gen_llr_vectors.py --seed 102 --llr-w 4 --soft 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_hard
back_llr_gen_hard.f      := dv/back/tb_llr_gen.f
back_llr_gen_hard.top    := tb_llr_gen
back_llr_gen_hard.seed   := 103
back_llr_gen_hard.params := SOFT_OUTPUT=0
back_llr_gen_hard.gen    := python3 dv/back/gen_llr_vectors.py --seed 103 --llr-w 8 --soft 0 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_no_qam256
back_llr_gen_no_qam256.f      := dv/back/tb_llr_gen.f
back_llr_gen_no_qam256.top    := tb_llr_gen
back_llr_gen_no_qam256.seed   := 104
back_llr_gen_no_qam256.params := QAM256=0
back_llr_gen_no_qam256.gen    := python3 dv/back/gen_llr_vectors.py --seed 104 --llr-w 8 --soft 1 --qam256 0 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_qam1024
back_llr_gen_qam1024.f      := dv/back/tb_llr_gen.f
back_llr_gen_qam1024.top    := tb_llr_gen
back_llr_gen_qam1024.seed   := 105
back_llr_gen_qam1024.params := QAM1024=1
back_llr_gen_qam1024.gen    := python3 dv/back/gen_llr_vectors.py --seed 105 --llr-w 8 --soft 1 --qam1024 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_qam1024_w4
back_llr_gen_qam1024_w4.f      := dv/back/tb_llr_gen.f
back_llr_gen_qam1024_w4.top    := tb_llr_gen
back_llr_gen_qam1024_w4.seed   := 106
back_llr_gen_qam1024_w4.params := QAM1024=1 LLR_W=4
back_llr_gen_qam1024_w4.gen    := python3 dv/back/gen_llr_vectors.py --seed 106 --llr-w 4 --soft 1 --qam1024 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_qam1024_hard
back_llr_gen_qam1024_hard.f      := dv/back/tb_llr_gen.f
back_llr_gen_qam1024_hard.top    := tb_llr_gen
back_llr_gen_qam1024_hard.seed   := 107
back_llr_gen_qam1024_hard.params := QAM1024=1 SOFT_OUTPUT=0
back_llr_gen_qam1024_hard.gen    := python3 dv/back/gen_llr_vectors.py --seed 107 --llr-w 8 --soft 0 --qam1024 1 --out $(TEST_DIR)/llr_vectors.txt

# llr generator, 8-layer builds
TESTS += back_llr_gen_l8
back_llr_gen_l8.f        := dv/back/tb_llr_gen.f
back_llr_gen_l8.top      := tb_llr_gen
back_llr_gen_l8.seed     := 131
back_llr_gen_l8.params   := LAYERS_MAX=8
back_llr_gen_l8.plusargs := +all_clipped=8
back_llr_gen_l8.gen      := python3 dv/back/gen_llr_vectors.py --seed 131 --llr-w 8 --soft 1 --layers-max 8 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_l8_qam1024
back_llr_gen_l8_qam1024.f        := dv/back/tb_llr_gen.f
back_llr_gen_l8_qam1024.top      := tb_llr_gen
back_llr_gen_l8_qam1024.seed     := 132
back_llr_gen_l8_qam1024.params   := LAYERS_MAX=8 QAM1024=1
back_llr_gen_l8_qam1024.plusargs := +all_clipped=8
back_llr_gen_l8_qam1024.gen      := python3 dv/back/gen_llr_vectors.py --seed 132 --llr-w 8 --soft 1 --qam1024 1 --layers-max 8 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_l8_qam1024_w4
back_llr_gen_l8_qam1024_w4.f        := dv/back/tb_llr_gen.f
back_llr_gen_l8_qam1024_w4.top      := tb_llr_gen
back_llr_gen_l8_qam1024_w4.seed     := 133
back_llr_gen_l8_qam1024_w4.params   := LAYERS_MAX=8 QAM1024=1 LLR_W=4
back_llr_gen_l8_qam1024_w4.plusargs := +all_clipped=8
back_llr_gen_l8_qam1024_w4.gen      := python3 dv/back/gen_llr_vectors.py --seed 133 --llr-w 4 --soft 1 --qam1024 1 --layers-max 8 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_l8_hard
back_llr_gen_l8_hard.f      := dv/back/tb_llr_gen.f
back_llr_gen_l8_hard.top    := tb_llr_gen
back_llr_gen_l8_hard.seed   := 134
back_llr_gen_l8_hard.params := LAYERS_MAX=8 SOFT_OUTPUT=0
back_llr_gen_l8_hard.gen    := python3 dv/back/gen_llr_vectors.py --seed 134 --llr-w 8 --soft 0 --layers-max 8 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_l8_qam1024_hard
back_llr_gen_l8_qam1024_hard.f      := dv/back/tb_llr_gen.f
back_llr_gen_l8_qam1024_hard.top    := tb_llr_gen
back_llr_gen_l8_qam1024_hard.seed   := 135
back_llr_gen_l8_qam1024_hard.params := LAYERS_MAX=8 QAM1024=1 SOFT_OUTPUT=0
back_llr_gen_l8_qam1024_hard.gen    := python3 dv/back/gen_llr_vectors.py --seed 135 --llr-w 8 --soft 0 --qam1024 1 --layers-max 8 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_l8_no_qam256_w4
back_llr_gen_l8_no_qam256_w4.f      := dv/back/tb_llr_gen.f
back_llr_gen_l8_no_qam256_w4.top    := tb_llr_gen
back_llr_gen_l8_no_qam256_w4.seed   := 136
back_llr_gen_l8_no_qam256_w4.params := LAYERS_MAX=8 QAM256=0 LLR_W=4
back_llr_gen_l8_no_qam256_w4.gen    := python3 dv/back/gen_llr_vectors.py --seed 136 --llr-w 4 --soft 1 --qam256 0 --layers-max 8 --out $(TEST_DIR)/llr_vectors.txt

# llr generator, a-priori input builds: extrinsic rule, saturated counter-hypotheses, prior fifo timing
TESTS += back_llr_gen_prior
back_llr_gen_prior.f      := dv/back/tb_llr_gen.f
back_llr_gen_prior.top    := tb_llr_gen
back_llr_gen_prior.seed   := 161
back_llr_gen_prior.params := PRIOR_INPUT=1
back_llr_gen_prior.gen    := python3 dv/back/gen_llr_vectors.py --seed 161 --llr-w 8 --soft 1 --prior 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_prior_w4
back_llr_gen_prior_w4.f      := dv/back/tb_llr_gen.f
back_llr_gen_prior_w4.top    := tb_llr_gen
back_llr_gen_prior_w4.seed   := 162
back_llr_gen_prior_w4.params := PRIOR_INPUT=1 LLR_W=4
back_llr_gen_prior_w4.gen    := python3 dv/back/gen_llr_vectors.py --seed 162 --llr-w 4 --soft 1 --prior 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_prior_no_qam256
back_llr_gen_prior_no_qam256.f      := dv/back/tb_llr_gen.f
back_llr_gen_prior_no_qam256.top    := tb_llr_gen
back_llr_gen_prior_no_qam256.seed   := 163
back_llr_gen_prior_no_qam256.params := PRIOR_INPUT=1 QAM256=0
back_llr_gen_prior_no_qam256.gen    := python3 dv/back/gen_llr_vectors.py --seed 163 --llr-w 8 --soft 1 --qam256 0 --prior 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_prior_qam1024
back_llr_gen_prior_qam1024.f      := dv/back/tb_llr_gen.f
back_llr_gen_prior_qam1024.top    := tb_llr_gen
back_llr_gen_prior_qam1024.seed   := 164
back_llr_gen_prior_qam1024.params := PRIOR_INPUT=1 QAM1024=1
back_llr_gen_prior_qam1024.gen    := python3 dv/back/gen_llr_vectors.py --seed 164 --llr-w 8 --soft 1 --qam1024 1 --prior 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_prior_l8
back_llr_gen_prior_l8.f        := dv/back/tb_llr_gen.f
back_llr_gen_prior_l8.top      := tb_llr_gen
back_llr_gen_prior_l8.seed     := 165
back_llr_gen_prior_l8.params   := PRIOR_INPUT=1 LAYERS_MAX=8
back_llr_gen_prior_l8.plusargs := +all_clipped=8
back_llr_gen_prior_l8.gen      := python3 dv/back/gen_llr_vectors.py --seed 165 --llr-w 8 --soft 1 --layers-max 8 --prior 1 --out $(TEST_DIR)/llr_vectors.txt

TESTS += back_llr_gen_prior_l8_qam1024_w4
back_llr_gen_prior_l8_qam1024_w4.f        := dv/back/tb_llr_gen.f
back_llr_gen_prior_l8_qam1024_w4.top      := tb_llr_gen
back_llr_gen_prior_l8_qam1024_w4.seed     := 166
back_llr_gen_prior_l8_qam1024_w4.params   := PRIOR_INPUT=1 LAYERS_MAX=8 QAM1024=1 LLR_W=4
back_llr_gen_prior_l8_qam1024_w4.plusargs := +all_clipped=8
back_llr_gen_prior_l8_qam1024_w4.gen      := python3 dv/back/gen_llr_vectors.py --seed 166 --llr-w 4 --soft 1 --qam1024 1 --layers-max 8 --prior 1 --out $(TEST_DIR)/llr_vectors.txt

# dispatch and reorder with behavioural lanes, the output stopped once so that the result fifos fill
TESTS += back_dispatch
back_dispatch.f      := dv/back/tb_dispatch.f
back_dispatch.top    := tb_dispatch
back_dispatch.seed   := 111
back_dispatch.params := NUM_LANES=2 FILL_STOP=1

TESTS += back_dispatch_one_lane
back_dispatch_one_lane.f      := dv/back/tb_dispatch.f
back_dispatch_one_lane.top    := tb_dispatch
back_dispatch_one_lane.seed   := 112
back_dispatch_one_lane.params := NUM_LANES=1 FILL_STOP=1

TESTS += back_dispatch_hard
back_dispatch_hard.f      := dv/back/tb_dispatch.f
back_dispatch_hard.top    := tb_dispatch
back_dispatch_hard.seed   := 114
back_dispatch_hard.params := NUM_LANES=2 SOFT_OUTPUT=0 FILL_STOP=1

TESTS += back_dispatch_no_qam256_w4
back_dispatch_no_qam256_w4.f      := dv/back/tb_dispatch.f
back_dispatch_no_qam256_w4.top    := tb_dispatch
back_dispatch_no_qam256_w4.seed   := 115
back_dispatch_no_qam256_w4.params := NUM_LANES=2 QAM256=0 LLR_W=4 FILL_STOP=1

TESTS += back_dispatch_qam1024
back_dispatch_qam1024.f      := dv/back/tb_dispatch.f
back_dispatch_qam1024.top    := tb_dispatch
back_dispatch_qam1024.seed   := 116
back_dispatch_qam1024.params := NUM_LANES=2 QAM1024=1 FILL_STOP=1

TESTS += back_dispatch_qam1024_hard
back_dispatch_qam1024_hard.f      := dv/back/tb_dispatch.f
back_dispatch_qam1024_hard.top    := tb_dispatch
back_dispatch_qam1024_hard.seed   := 117
back_dispatch_qam1024_hard.params := NUM_LANES=1 QAM1024=1 SOFT_OUTPUT=0 FILL_STOP=1

TESTS += back_dispatch_qam1024_macros
back_dispatch_qam1024_macros.f      := dv/back/tb_dispatch_macros.f
back_dispatch_qam1024_macros.top    := tb_dispatch
back_dispatch_qam1024_macros.seed   := 118
back_dispatch_qam1024_macros.params := NUM_LANES=2 QAM1024=1 VECTORS=1500 FILL_STOP=1

TESTS += back_dispatch_macros
back_dispatch_macros.f      := dv/back/tb_dispatch_macros.f
back_dispatch_macros.top    := tb_dispatch
back_dispatch_macros.seed   := 113
back_dispatch_macros.params := NUM_LANES=2 VECTORS=1500 FILL_STOP=1

# dispatch and reorder, 8-layer builds, with lanes as slow as the 16-level lane
TESTS += back_dispatch_l8
back_dispatch_l8.f      := dv/back/tb_dispatch.f
back_dispatch_l8.top    := tb_dispatch
back_dispatch_l8.seed   := 141
back_dispatch_l8.params := NUM_LANES=2 LAYERS_MAX=8 LANE_LATENCY=330 FILL_STOP=1

TESTS += back_dispatch_l8_one_lane
back_dispatch_l8_one_lane.f      := dv/back/tb_dispatch.f
back_dispatch_l8_one_lane.top    := tb_dispatch
back_dispatch_l8_one_lane.seed   := 142
back_dispatch_l8_one_lane.params := NUM_LANES=1 LAYERS_MAX=8 LANE_LATENCY=330 FILL_STOP=1

TESTS += back_dispatch_l8_hard
back_dispatch_l8_hard.f      := dv/back/tb_dispatch.f
back_dispatch_l8_hard.top    := tb_dispatch
back_dispatch_l8_hard.seed   := 143
back_dispatch_l8_hard.params := NUM_LANES=2 LAYERS_MAX=8 SOFT_OUTPUT=0 FILL_STOP=1

TESTS += back_dispatch_l8_no_qam256_w4
back_dispatch_l8_no_qam256_w4.f      := dv/back/tb_dispatch.f
back_dispatch_l8_no_qam256_w4.top    := tb_dispatch
back_dispatch_l8_no_qam256_w4.seed   := 144
back_dispatch_l8_no_qam256_w4.params := NUM_LANES=2 LAYERS_MAX=8 QAM256=0 LLR_W=4 FILL_STOP=1

TESTS += back_dispatch_l8_qam1024
back_dispatch_l8_qam1024.f      := dv/back/tb_dispatch.f
back_dispatch_l8_qam1024.top    := tb_dispatch
back_dispatch_l8_qam1024.seed   := 145
back_dispatch_l8_qam1024.params := NUM_LANES=2 LAYERS_MAX=8 QAM1024=1 LANE_LATENCY=330 FILL_STOP=1

TESTS += back_dispatch_l8_macros
back_dispatch_l8_macros.f      := dv/back/tb_dispatch_macros.f
back_dispatch_l8_macros.top    := tb_dispatch
back_dispatch_l8_macros.seed   := 146
back_dispatch_l8_macros.params := NUM_LANES=2 LAYERS_MAX=8 LANE_LATENCY=330 VECTORS=2000 FILL_STOP=1

TESTS += back_dispatch_l8_qam1024_macros
back_dispatch_l8_qam1024_macros.f      := dv/back/tb_dispatch_macros.f
back_dispatch_l8_qam1024_macros.top    := tb_dispatch
back_dispatch_l8_qam1024_macros.seed   := 147
back_dispatch_l8_qam1024_macros.params := NUM_LANES=2 LAYERS_MAX=8 QAM1024=1 VECTORS=2000 FILL_STOP=1

# dispatch with the prior fifo, lanes slow enough to fill it
TESTS += back_dispatch_prior
back_dispatch_prior.f      := dv/back/tb_dispatch.f
back_dispatch_prior.top    := tb_dispatch
back_dispatch_prior.seed   := 171
back_dispatch_prior.params := NUM_LANES=2 PRIOR_INPUT=1 LANE_STOP=1 FILL_STOP=1

TESTS += back_dispatch_prior_one_lane
back_dispatch_prior_one_lane.f      := dv/back/tb_dispatch.f
back_dispatch_prior_one_lane.top    := tb_dispatch
back_dispatch_prior_one_lane.seed   := 172
back_dispatch_prior_one_lane.params := NUM_LANES=1 PRIOR_INPUT=1 LANE_STOP=1 FILL_STOP=1

TESTS += back_dispatch_prior_no_qam256_w4
back_dispatch_prior_no_qam256_w4.f      := dv/back/tb_dispatch.f
back_dispatch_prior_no_qam256_w4.top    := tb_dispatch
back_dispatch_prior_no_qam256_w4.seed   := 173
back_dispatch_prior_no_qam256_w4.params := NUM_LANES=2 PRIOR_INPUT=1 QAM256=0 LLR_W=4 LANE_STOP=1 FILL_STOP=1

TESTS += back_dispatch_prior_macros
back_dispatch_prior_macros.f      := dv/back/tb_dispatch_macros.f
back_dispatch_prior_macros.top    := tb_dispatch
back_dispatch_prior_macros.seed   := 174
back_dispatch_prior_macros.params := NUM_LANES=2 PRIOR_INPUT=1 LANE_STOP=1 VECTORS=1500 FILL_STOP=1

TESTS += back_dispatch_prior_qam1024
back_dispatch_prior_qam1024.f      := dv/back/tb_dispatch.f
back_dispatch_prior_qam1024.top    := tb_dispatch
back_dispatch_prior_qam1024.seed   := 175
back_dispatch_prior_qam1024.params := NUM_LANES=2 PRIOR_INPUT=1 QAM1024=1 LANE_STOP=1 FILL_STOP=1

TESTS += back_dispatch_prior_l8
back_dispatch_prior_l8.f      := dv/back/tb_dispatch.f
back_dispatch_prior_l8.top    := tb_dispatch
back_dispatch_prior_l8.seed   := 176
back_dispatch_prior_l8.params := NUM_LANES=2 PRIOR_INPUT=1 LAYERS_MAX=8 LANE_LATENCY=330 LANE_STOP=1 FILL_STOP=1

TESTS += back_dispatch_prior_l8_qam1024_macros
back_dispatch_prior_l8_qam1024_macros.f      := dv/back/tb_dispatch_macros.f
back_dispatch_prior_l8_qam1024_macros.top    := tb_dispatch
back_dispatch_prior_l8_qam1024_macros.seed   := 177
back_dispatch_prior_l8_qam1024_macros.params := NUM_LANES=2 PRIOR_INPUT=1 LAYERS_MAX=8 QAM1024=1 LANE_STOP=1 VECTORS=2000 FILL_STOP=1

# output packer
TESTS += back_out_pack
back_out_pack.f    := dv/back/tb_out_pack.f
back_out_pack.top  := tb_out_pack
back_out_pack.seed := 121

TESTS += back_out_pack_w4
back_out_pack_w4.f      := dv/back/tb_out_pack.f
back_out_pack_w4.top    := tb_out_pack
back_out_pack_w4.seed   := 122
back_out_pack_w4.params := LLR_W=4

TESTS += back_out_pack_hard
back_out_pack_hard.f      := dv/back/tb_out_pack.f
back_out_pack_hard.top    := tb_out_pack
back_out_pack_hard.seed   := 123
back_out_pack_hard.params := SOFT_OUTPUT=0

TESTS += back_out_pack_no_qam256
back_out_pack_no_qam256.f      := dv/back/tb_out_pack.f
back_out_pack_no_qam256.top    := tb_out_pack
back_out_pack_no_qam256.seed   := 125
back_out_pack_no_qam256.params := QAM256=0

TESTS += back_out_pack_saturate
back_out_pack_saturate.f      := dv/back/tb_out_pack.f
back_out_pack_saturate.top    := tb_out_pack
back_out_pack_saturate.seed   := 124
back_out_pack_saturate.params := JOBS=2 LONG_JOB=16777300

TESTS += back_out_pack_qam1024
back_out_pack_qam1024.f      := dv/back/tb_out_pack.f
back_out_pack_qam1024.top    := tb_out_pack
back_out_pack_qam1024.seed   := 126
back_out_pack_qam1024.params := QAM1024=1 LONG_JOB=4000

TESTS += back_out_pack_qam1024_w4
back_out_pack_qam1024_w4.f      := dv/back/tb_out_pack.f
back_out_pack_qam1024_w4.top    := tb_out_pack
back_out_pack_qam1024_w4.seed   := 127
back_out_pack_qam1024_w4.params := QAM1024=1 LLR_W=4

TESTS += back_out_pack_qam1024_hard
back_out_pack_qam1024_hard.f      := dv/back/tb_out_pack.f
back_out_pack_qam1024_hard.top    := tb_out_pack
back_out_pack_qam1024_hard.seed   := 128
back_out_pack_qam1024_hard.params := QAM1024=1 SOFT_OUTPUT=0

# output packer, 8-layer builds
TESTS += back_out_pack_l8
back_out_pack_l8.f      := dv/back/tb_out_pack.f
back_out_pack_l8.top    := tb_out_pack
back_out_pack_l8.seed   := 151
back_out_pack_l8.params := LAYERS_MAX=8 LONG_JOB=300000

TESTS += back_out_pack_l8_qam1024
back_out_pack_l8_qam1024.f      := dv/back/tb_out_pack.f
back_out_pack_l8_qam1024.top    := tb_out_pack
back_out_pack_l8_qam1024.seed   := 152
back_out_pack_l8_qam1024.params := LAYERS_MAX=8 QAM1024=1 LONG_JOB=4000

TESTS += back_out_pack_l8_saturate
back_out_pack_l8_saturate.f      := dv/back/tb_out_pack.f
back_out_pack_l8_saturate.top    := tb_out_pack
back_out_pack_l8_saturate.seed   := 153
back_out_pack_l8_saturate.params := LAYERS_MAX=8 QAM1024=1 JOBS=2 LONG_JOB=1700000

TESTS += back_out_pack_l8_hard
back_out_pack_l8_hard.f      := dv/back/tb_out_pack.f
back_out_pack_l8_hard.top    := tb_out_pack
back_out_pack_l8_hard.seed   := 154
back_out_pack_l8_hard.params := LAYERS_MAX=8 SOFT_OUTPUT=0

TESTS += back_out_pack_l8_no_qam256_w4
back_out_pack_l8_no_qam256_w4.f      := dv/back/tb_out_pack.f
back_out_pack_l8_no_qam256_w4.top    := tb_out_pack
back_out_pack_l8_no_qam256_w4.seed   := 155
back_out_pack_l8_no_qam256_w4.params := LAYERS_MAX=8 QAM256=0 LLR_W=4
