# one test per model case, default build
TESTS += top_back_to_back
top_back_to_back.f        := dv/top/tb_top.f
top_back_to_back.top      := tb_top
top_back_to_back.seed     := 101
top_back_to_back.dut      := anp_top
top_back_to_back.plusargs := +case=back_to_back +gap_pct=20 +ready_pct=70
top_back_to_back.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case back_to_back

TESTS += top_basic
top_basic.f        := dv/top/tb_top.f
top_basic.top      := tb_top
top_basic.seed     := 102
top_basic.dut      := anp_top
top_basic.plusargs := +case=basic +gap_pct=0 +ready_pct=100
top_basic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case basic

TESTS += top_cfg_in_flight
top_cfg_in_flight.f        := dv/top/tb_top.f
top_cfg_in_flight.top      := tb_top
top_cfg_in_flight.seed     := 103
top_cfg_in_flight.dut      := anp_top
top_cfg_in_flight.plusargs := +case=cfg_in_flight +gap_pct=40 +ready_pct=50
top_cfg_in_flight.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case cfg_in_flight

TESTS += top_frame_apb
top_frame_apb.f        := dv/top/tb_top.f
top_frame_apb.top      := tb_top
top_frame_apb.seed     := 104
top_frame_apb.dut      := anp_top
top_frame_apb.plusargs := +case=frame_apb +gap_pct=10 +ready_pct=90
top_frame_apb.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_apb

TESTS += top_frame_chan_no_tlast
top_frame_chan_no_tlast.f        := dv/top/tb_top.f
top_frame_chan_no_tlast.top      := tb_top
top_frame_chan_no_tlast.seed     := 105
top_frame_chan_no_tlast.dut      := anp_top
top_frame_chan_no_tlast.plusargs := +case=frame_chan_no_tlast +gap_pct=20 +ready_pct=70
top_frame_chan_no_tlast.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chan_no_tlast

TESTS += top_frame_chan_old_slot
top_frame_chan_old_slot.f        := dv/top/tb_top.f
top_frame_chan_old_slot.top      := tb_top
top_frame_chan_old_slot.seed     := 106
top_frame_chan_old_slot.dut      := anp_top
top_frame_chan_old_slot.plusargs := +case=frame_chan_old_slot +gap_pct=0 +ready_pct=100
top_frame_chan_old_slot.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chan_old_slot

TESTS += top_frame_chan_slot_change
top_frame_chan_slot_change.f        := dv/top/tb_top.f
top_frame_chan_slot_change.top      := tb_top
top_frame_chan_slot_change.seed     := 107
top_frame_chan_slot_change.dut      := anp_top
top_frame_chan_slot_change.plusargs := +case=frame_chan_slot_change +gap_pct=40 +ready_pct=50
top_frame_chan_slot_change.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chan_slot_change

TESTS += top_frame_chan_tlast_early
top_frame_chan_tlast_early.f        := dv/top/tb_top.f
top_frame_chan_tlast_early.top      := tb_top
top_frame_chan_tlast_early.seed     := 108
top_frame_chan_tlast_early.dut      := anp_top
top_frame_chan_tlast_early.plusargs := +case=frame_chan_tlast_early +gap_pct=10 +ready_pct=90
top_frame_chan_tlast_early.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chan_tlast_early

TESTS += top_frame_commit
top_frame_commit.f        := dv/top/tb_top.f
top_frame_commit.top      := tb_top
top_frame_commit.seed     := 109
top_frame_commit.dut      := anp_top
top_frame_commit.plusargs := +case=frame_commit +gap_pct=20 +ready_pct=70
top_frame_commit.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_commit

TESTS += top_frame_last_group_early
top_frame_last_group_early.f        := dv/top/tb_top.f
top_frame_last_group_early.top      := tb_top
top_frame_last_group_early.seed     := 110
top_frame_last_group_early.dut      := anp_top
top_frame_last_group_early.plusargs := +case=frame_last_group_early +gap_pct=0 +ready_pct=100
top_frame_last_group_early.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_last_group_early

TESTS += top_frame_last_group_missing
top_frame_last_group_missing.f        := dv/top/tb_top.f
top_frame_last_group_missing.top      := tb_top
top_frame_last_group_missing.seed     := 111
top_frame_last_group_missing.dut      := anp_top
top_frame_last_group_missing.plusargs := +case=frame_last_group_missing +gap_pct=40 +ready_pct=50
top_frame_last_group_missing.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_last_group_missing

TESTS += top_frame_samp_no_tlast
top_frame_samp_no_tlast.f        := dv/top/tb_top.f
top_frame_samp_no_tlast.top      := tb_top
top_frame_samp_no_tlast.seed     := 112
top_frame_samp_no_tlast.dut      := anp_top
top_frame_samp_no_tlast.plusargs := +case=frame_samp_no_tlast +gap_pct=10 +ready_pct=90
top_frame_samp_no_tlast.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_samp_no_tlast

TESTS += top_frame_samp_old_slot
top_frame_samp_old_slot.f        := dv/top/tb_top.f
top_frame_samp_old_slot.top      := tb_top
top_frame_samp_old_slot.seed     := 113
top_frame_samp_old_slot.dut      := anp_top
top_frame_samp_old_slot.plusargs := +case=frame_samp_old_slot +gap_pct=20 +ready_pct=70
top_frame_samp_old_slot.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_samp_old_slot

TESTS += top_frame_samp_skip
top_frame_samp_skip.f        := dv/top/tb_top.f
top_frame_samp_skip.top      := tb_top
top_frame_samp_skip.seed     := 114
top_frame_samp_skip.dut      := anp_top
top_frame_samp_skip.plusargs := +case=frame_samp_skip +gap_pct=0 +ready_pct=100
top_frame_samp_skip.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_samp_skip

TESTS += top_frame_samp_slot_change
top_frame_samp_slot_change.f        := dv/top/tb_top.f
top_frame_samp_slot_change.top      := tb_top
top_frame_samp_slot_change.seed     := 115
top_frame_samp_slot_change.dut      := anp_top
top_frame_samp_slot_change.plusargs := +case=frame_samp_slot_change +gap_pct=40 +ready_pct=50
top_frame_samp_slot_change.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_samp_slot_change

TESTS += top_frame_samp_tlast_early
top_frame_samp_tlast_early.f        := dv/top/tb_top.f
top_frame_samp_tlast_early.top      := tb_top
top_frame_samp_tlast_early.seed     := 116
top_frame_samp_tlast_early.dut      := anp_top
top_frame_samp_tlast_early.plusargs := +case=frame_samp_tlast_early +gap_pct=10 +ready_pct=90
top_frame_samp_tlast_early.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_samp_tlast_early

TESTS += top_k1
top_k1.f        := dv/top/tb_top.f
top_k1.top      := tb_top
top_k1.seed     := 117
top_k1.dut      := anp_top
top_k1.plusargs := +case=k1 +gap_pct=20 +ready_pct=70
top_k1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case k1

TESTS += top_k_large
top_k_large.f        := dv/top/tb_top.f
top_k_large.top      := tb_top
top_k_large.seed     := 118
top_k_large.dut      := anp_top
top_k_large.plusargs := +case=k_large +gap_pct=0 +ready_pct=100
top_k_large.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case k_large

TESTS += top_kmax
top_kmax.f        := dv/top/tb_top.f
top_kmax.top      := tb_top
top_kmax.seed     := 119
top_kmax.dut      := anp_top
top_kmax.plusargs := +case=kmax +gap_pct=40 +ready_pct=50
top_kmax.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case kmax

TESTS += top_layers
top_layers.f        := dv/top/tb_top.f
top_layers.top      := tb_top
top_layers.seed     := 120
top_layers.dut      := anp_top
top_layers.plusargs := +case=layers +gap_pct=10 +ready_pct=90
top_layers.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case layers

TESTS += top_mixed_modulation
top_mixed_modulation.f        := dv/top/tb_top.f
top_mixed_modulation.top      := tb_top
top_mixed_modulation.seed     := 121
top_mixed_modulation.dut      := anp_top
top_mixed_modulation.plusargs := +case=mixed_modulation +gap_pct=20 +ready_pct=70
top_mixed_modulation.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mixed_modulation

TESTS += top_ml_k32
top_ml_k32.f        := dv/top/tb_top.f
top_ml_k32.top      := tb_top
top_ml_k32.seed     := 122
top_ml_k32.dut      := anp_top
top_ml_k32.plusargs := +case=ml_k32 +gap_pct=0 +ready_pct=100
top_ml_k32.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case ml_k32

TESTS += top_modulation
top_modulation.f        := dv/top/tb_top.f
top_modulation.top      := tb_top
top_modulation.seed     := 123
top_modulation.dut      := anp_top
top_modulation.plusargs := +case=modulation +gap_pct=40 +ready_pct=50
top_modulation.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case modulation

TESTS += top_random_4layer
top_random_4layer.f        := dv/top/tb_top.f
top_random_4layer.top      := tb_top
top_random_4layer.seed     := 124
top_random_4layer.dut      := anp_top
top_random_4layer.plusargs := +case=random_4layer +gap_pct=10 +ready_pct=90
top_random_4layer.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case random_4layer

TESTS += top_rank_deficient
top_rank_deficient.f        := dv/top/tb_top.f
top_rank_deficient.top      := tb_top
top_rank_deficient.seed     := 125
top_rank_deficient.dut      := anp_top
top_rank_deficient.plusargs := +case=rank_deficient +gap_pct=20 +ready_pct=70
top_rank_deficient.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rank_deficient

TESTS += top_saturated_ped
top_saturated_ped.f        := dv/top/tb_top.f
top_saturated_ped.top      := tb_top
top_saturated_ped.seed     := 126
top_saturated_ped.dut      := anp_top
top_saturated_ped.plusargs := +case=saturated_ped +gap_pct=0 +ready_pct=100
top_saturated_ped.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case saturated_ped

TESTS += top_slot_missing_last_group
top_slot_missing_last_group.f        := dv/top/tb_top.f
top_slot_missing_last_group.top      := tb_top
top_slot_missing_last_group.seed     := 127
top_slot_missing_last_group.dut      := anp_top
top_slot_missing_last_group.plusargs := +case=slot_missing_last_group +gap_pct=40 +ready_pct=50
top_slot_missing_last_group.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case slot_missing_last_group

TESTS += top_slot_missing_tlast
top_slot_missing_tlast.f        := dv/top/tb_top.f
top_slot_missing_tlast.top      := tb_top
top_slot_missing_tlast.seed     := 128
top_slot_missing_tlast.dut      := anp_top
top_slot_missing_tlast.plusargs := +case=slot_missing_tlast +gap_pct=10 +ready_pct=90
top_slot_missing_tlast.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case slot_missing_tlast

TESTS += top_slot_reset_leftover
top_slot_reset_leftover.f        := dv/top/tb_top.f
top_slot_reset_leftover.top      := tb_top
top_slot_reset_leftover.seed     := 129
top_slot_reset_leftover.dut      := anp_top
top_slot_reset_leftover.plusargs := +case=slot_reset_leftover +gap_pct=20 +ready_pct=70
top_slot_reset_leftover.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case slot_reset_leftover

TESTS += top_stats_overflow
top_stats_overflow.f        := dv/top/tb_top.f
top_stats_overflow.top      := tb_top
top_stats_overflow.seed     := 130
top_stats_overflow.dut      := anp_top
top_stats_overflow.plusargs := +case=stats_overflow +gap_pct=0 +ready_pct=100
top_stats_overflow.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case stats_overflow

TESTS += top_throughput
top_throughput.f        := dv/top/tb_top.f
top_throughput.top      := tb_top
top_throughput.seed     := 131
top_throughput.dut      := anp_top
top_throughput.plusargs := +case=throughput +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_throughput.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case throughput

TESTS += top_zero_channel
top_zero_channel.f        := dv/top/tb_top.f
top_zero_channel.top      := tb_top
top_zero_channel.seed     := 132
top_zero_channel.dut      := anp_top
top_zero_channel.plusargs := +case=zero_channel +gap_pct=10 +ready_pct=90
top_zero_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case zero_channel

TESTS += top_weak_channel
top_weak_channel.f        := dv/top/tb_top.f
top_weak_channel.top      := tb_top
top_weak_channel.seed     := 133
top_weak_channel.dut      := anp_top
top_weak_channel.plusargs := +case=weak_channel +gap_pct=10 +ready_pct=40
top_weak_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case weak_channel

# one lane
TESTS += top_basic_one_lane
top_basic_one_lane.f        := dv/top/tb_top.f
top_basic_one_lane.top      := tb_top
top_basic_one_lane.seed     := 201
top_basic_one_lane.dut      := anp_top
top_basic_one_lane.params   := NUM_LANES=1
top_basic_one_lane.plusargs := +case=basic +gap_pct=20 +ready_pct=70
top_basic_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case basic --build NUM_LANES=1

TESTS += top_back_to_back_one_lane
top_back_to_back_one_lane.f        := dv/top/tb_top.f
top_back_to_back_one_lane.top      := tb_top
top_back_to_back_one_lane.seed     := 202
top_back_to_back_one_lane.dut      := anp_top
top_back_to_back_one_lane.params   := NUM_LANES=1
top_back_to_back_one_lane.plusargs := +case=back_to_back +gap_pct=0 +ready_pct=100
top_back_to_back_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case back_to_back --build NUM_LANES=1

# hard output
TESTS += top_basic_hard
top_basic_hard.f        := dv/top/tb_top.f
top_basic_hard.top      := tb_top
top_basic_hard.seed     := 203
top_basic_hard.dut      := anp_top
top_basic_hard.params   := SOFT_OUTPUT=0
top_basic_hard.plusargs := +case=basic +gap_pct=20 +ready_pct=70
top_basic_hard.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case basic --build SOFT_OUTPUT=0

# 4-bit llrs
TESTS += top_basic_llr_w4
top_basic_llr_w4.f        := dv/top/tb_top.f
top_basic_llr_w4.top      := tb_top
top_basic_llr_w4.seed     := 205
top_basic_llr_w4.dut      := anp_top
top_basic_llr_w4.params   := LLR_W=4
top_basic_llr_w4.plusargs := +case=basic +gap_pct=20 +ready_pct=70
top_basic_llr_w4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case basic --build LLR_W=4

# no 256-QAM
TESTS += top_basic_no_qam256
top_basic_no_qam256.f        := dv/top/tb_top.f
top_basic_no_qam256.top      := tb_top
top_basic_no_qam256.seed     := 204
top_basic_no_qam256.dut      := anp_top
top_basic_no_qam256.params   := QAM256=0
top_basic_no_qam256.plusargs := +case=basic +gap_pct=20 +ready_pct=70
top_basic_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case basic --build QAM256=0

# the same job with one RE offered every 4 cycles, which must see no s_samp stall
TESTS += top_throughput_paced
top_throughput_paced.f        := dv/top/tb_top.f
top_throughput_paced.top      := tb_top
top_throughput_paced.seed     := 139
top_throughput_paced.dut      := anp_top
top_throughput_paced.plusargs := +case=throughput +gap_pct=0 +samp_period=4 +ready_pct=100 +measure +latency_limit=200 +stall_free
top_throughput_paced.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case throughput

TESTS += top_frame_chan_drop_slot_change
top_frame_chan_drop_slot_change.f        := dv/top/tb_top.f
top_frame_chan_drop_slot_change.top      := tb_top
top_frame_chan_drop_slot_change.seed     := 140
top_frame_chan_drop_slot_change.dut      := anp_top
top_frame_chan_drop_slot_change.plusargs := +case=frame_chan_drop_slot_change +gap_pct=30 +ready_pct=60
top_frame_chan_drop_slot_change.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chan_drop_slot_change

# reset in traffic
TESTS += top_reset_chan
top_reset_chan.f        := dv/top/tb_top.f
top_reset_chan.top      := tb_top
top_reset_chan.seed     := 141
top_reset_chan.dut      := anp_top
top_reset_chan.plusargs := +case=reset_chan +gap_pct=20 +ready_pct=70
top_reset_chan.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_chan

TESTS += top_reset_samp
top_reset_samp.f        := dv/top/tb_top.f
top_reset_samp.top      := tb_top
top_reset_samp.seed     := 142
top_reset_samp.dut      := anp_top
top_reset_samp.plusargs := +case=reset_samp +gap_pct=10 +ready_pct=80
top_reset_samp.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_samp

TESTS += top_reset_stats
top_reset_stats.f        := dv/top/tb_top.f
top_reset_stats.top      := tb_top
top_reset_stats.seed     := 143
top_reset_stats.dut      := anp_top
top_reset_stats.plusargs := +case=reset_stats +gap_pct=30 +ready_pct=60
top_reset_stats.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_stats

TESTS += top_reset_samp_one_lane
top_reset_samp_one_lane.f        := dv/top/tb_top.f
top_reset_samp_one_lane.top      := tb_top
top_reset_samp_one_lane.seed     := 205
top_reset_samp_one_lane.dut      := anp_top
top_reset_samp_one_lane.params   := NUM_LANES=1
top_reset_samp_one_lane.plusargs := +case=reset_samp +gap_pct=10 +ready_pct=80
top_reset_samp_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_samp --build NUM_LANES=1

# builds without 256-QAM, with 4-bit LLRs and with hard output only
TESTS += top_mixed_k32_no_qam256
top_mixed_k32_no_qam256.f        := dv/top/tb_top.f
top_mixed_k32_no_qam256.top      := tb_top
top_mixed_k32_no_qam256.seed     := 301
top_mixed_k32_no_qam256.dut      := anp_top
top_mixed_k32_no_qam256.params   := QAM256=0
top_mixed_k32_no_qam256.plusargs := +case=mixed_k32 +gap_pct=20 +ready_pct=70
top_mixed_k32_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mixed_k32 --build QAM256=0

TESTS += top_mixed_k1_no_qam256
top_mixed_k1_no_qam256.f        := dv/top/tb_top.f
top_mixed_k1_no_qam256.top      := tb_top
top_mixed_k1_no_qam256.seed     := 302
top_mixed_k1_no_qam256.dut      := anp_top
top_mixed_k1_no_qam256.params   := QAM256=0
top_mixed_k1_no_qam256.plusargs := +case=mixed_k1 +gap_pct=30 +ready_pct=60
top_mixed_k1_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mixed_k1 --build QAM256=0

TESTS += top_commit_qam256_no_qam256
top_commit_qam256_no_qam256.f        := dv/top/tb_top.f
top_commit_qam256_no_qam256.top      := tb_top
top_commit_qam256_no_qam256.seed     := 303
top_commit_qam256_no_qam256.dut      := anp_top
top_commit_qam256_no_qam256.params   := QAM256=0
top_commit_qam256_no_qam256.plusargs := +case=commit_qam256 +gap_pct=10 +ready_pct=90
top_commit_qam256_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case commit_qam256 --build QAM256=0

TESTS += top_mixed_llr_w4
top_mixed_llr_w4.f        := dv/top/tb_top.f
top_mixed_llr_w4.top      := tb_top
top_mixed_llr_w4.seed     := 304
top_mixed_llr_w4.dut      := anp_top
top_mixed_llr_w4.params   := LLR_W=4
top_mixed_llr_w4.plusargs := +case=mixed_llr_clip +gap_pct=20 +ready_pct=70
top_mixed_llr_w4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mixed_llr_clip --build LLR_W=4

TESTS += top_mixed_llr_clip
top_mixed_llr_clip.f        := dv/top/tb_top.f
top_mixed_llr_clip.top      := tb_top
top_mixed_llr_clip.seed     := 305
top_mixed_llr_clip.dut      := anp_top
top_mixed_llr_clip.plusargs := +case=mixed_llr_clip +gap_pct=0 +ready_pct=100
top_mixed_llr_clip.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mixed_llr_clip

TESTS += top_back_to_back_hard
top_back_to_back_hard.f        := dv/top/tb_top.f
top_back_to_back_hard.top      := tb_top
top_back_to_back_hard.seed     := 306
top_back_to_back_hard.dut      := anp_top
top_back_to_back_hard.params   := SOFT_OUTPUT=0
top_back_to_back_hard.plusargs := +case=back_to_back +gap_pct=20 +ready_pct=70
top_back_to_back_hard.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case back_to_back --build SOFT_OUTPUT=0

TESTS += top_frame_commit_hard
top_frame_commit_hard.f        := dv/top/tb_top.f
top_frame_commit_hard.top      := tb_top
top_frame_commit_hard.seed     := 307
top_frame_commit_hard.dut      := anp_top
top_frame_commit_hard.params   := SOFT_OUTPUT=0
top_frame_commit_hard.plusargs := +case=frame_commit +gap_pct=10 +ready_pct=90
top_frame_commit_hard.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_commit --build SOFT_OUTPUT=0

TESTS += top_commit_held_job
top_commit_held_job.f        := dv/top/tb_top.f
top_commit_held_job.top      := tb_top
top_commit_held_job.seed     := 160
top_commit_held_job.dut      := anp_top
top_commit_held_job.plusargs := +case=commit_held_job +gap_pct=0 +ready_pct=100
top_commit_held_job.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case commit_held_job

TESTS += top_chan_old_slot_held
top_chan_old_slot_held.f        := dv/top/tb_top.f
top_chan_old_slot_held.top      := tb_top
top_chan_old_slot_held.seed     := 162
top_chan_old_slot_held.dut      := anp_top
top_chan_old_slot_held.plusargs := +case=chan_old_slot_held +gap_pct=0 +ready_pct=100
top_chan_old_slot_held.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case chan_old_slot_held

TESTS += top_skip_held
top_skip_held.f        := dv/top/tb_top.f
top_skip_held.top      := tb_top
top_skip_held.seed     := 163
top_skip_held.dut      := anp_top
top_skip_held.plusargs := +case=skip_held +gap_pct=0 +ready_pct=100
top_skip_held.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case skip_held

TESTS += top_pad_held
top_pad_held.f        := dv/top/tb_top.f
top_pad_held.top      := tb_top
top_pad_held.seed     := 164
top_pad_held.dut      := anp_top
top_pad_held.plusargs := +case=pad_held +gap_pct=0 +ready_pct=100
top_pad_held.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case pad_held

TESTS += top_reset_held
top_reset_held.f        := dv/top/tb_top.f
top_reset_held.top      := tb_top
top_reset_held.seed     := 165
top_reset_held.dut      := anp_top
top_reset_held.plusargs := +case=reset_held +gap_pct=0 +ready_pct=100
top_reset_held.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_held

TESTS += top_throughput_backpressure
top_throughput_backpressure.f        := dv/top/tb_top.f
top_throughput_backpressure.top      := tb_top
top_throughput_backpressure.seed     := 166
top_throughput_backpressure.dut      := anp_top
top_throughput_backpressure.plusargs := +case=throughput +gap_pct=0 +ready_pct=4
top_throughput_backpressure.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case throughput

TESTS += top_latency_late_channel
top_latency_late_channel.f        := dv/top/tb_top.f
top_latency_late_channel.top      := tb_top
top_latency_late_channel.seed     := 167
top_latency_late_channel.dut      := anp_top
top_latency_late_channel.plusargs := +case=latency_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_latency_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_late_channel

TESTS += top_throughput_two_jobs
top_throughput_two_jobs.f        := dv/top/tb_top.f
top_throughput_two_jobs.top      := tb_top
top_throughput_two_jobs.seed     := 168
top_throughput_two_jobs.dut      := anp_top
top_throughput_two_jobs.plusargs := +case=throughput_two_jobs +gap_pct=0 +samp_period=4 +ready_pct=100 +measure +latency_limit=200 +stall_free
top_throughput_two_jobs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case throughput_two_jobs

# register accesses in traffic, checked against the specification by tb_top_reg_checker
TESTS += top_apb_read_traffic
top_apb_read_traffic.f        := dv/top/tb_top.f
top_apb_read_traffic.top      := tb_top
top_apb_read_traffic.seed     := 170
top_apb_read_traffic.dut      := anp_top
top_apb_read_traffic.plusargs := +case=apb_read_traffic +gap_pct=30 +ready_pct=50 +reg_check +bg_pct=60 +bg_error_pct=10 +bg_pop
top_apb_read_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_read_traffic

TESTS += top_apb_read_traffic_one_lane
top_apb_read_traffic_one_lane.f        := dv/top/tb_top.f
top_apb_read_traffic_one_lane.top      := tb_top
top_apb_read_traffic_one_lane.seed     := 171
top_apb_read_traffic_one_lane.dut      := anp_top
top_apb_read_traffic_one_lane.params   := NUM_LANES=1
top_apb_read_traffic_one_lane.plusargs := +case=apb_read_traffic +gap_pct=10 +ready_pct=30 +reg_check +bg_pct=80 +bg_error_pct=10 +bg_pop
top_apb_read_traffic_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_read_traffic --build NUM_LANES=1

TESTS += top_apb_error_traffic
top_apb_error_traffic.f        := dv/top/tb_top.f
top_apb_error_traffic.top      := tb_top
top_apb_error_traffic.seed     := 172
top_apb_error_traffic.dut      := anp_top
top_apb_error_traffic.plusargs := +case=apb_error_traffic +gap_pct=20 +ready_pct=60 +reg_check +bg_pct=60 +bg_error_pct=60 +bg_pop
top_apb_error_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_error_traffic

TESTS += top_apb_cfg_traffic
top_apb_cfg_traffic.f        := dv/top/tb_top.f
top_apb_cfg_traffic.top      := tb_top
top_apb_cfg_traffic.seed     := 173
top_apb_cfg_traffic.dut      := anp_top
top_apb_cfg_traffic.plusargs := +case=apb_cfg_traffic +gap_pct=20 +ready_pct=60 +reg_check +bg_pct=40 +bg_error_pct=10
top_apb_cfg_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_cfg_traffic

TESTS += top_apb_cfg_held
top_apb_cfg_held.f        := dv/top/tb_top.f
top_apb_cfg_held.top      := tb_top
top_apb_cfg_held.seed     := 176
top_apb_cfg_held.dut      := anp_top
top_apb_cfg_held.plusargs := +case=apb_cfg_held +gap_pct=0 +ready_pct=10 +reg_check +bg_pct=30 +bg_error_pct=10 +reg_trace
top_apb_cfg_held.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_cfg_held

TESTS += top_apb_read_traffic_hard
top_apb_read_traffic_hard.f        := dv/top/tb_top.f
top_apb_read_traffic_hard.top      := tb_top
top_apb_read_traffic_hard.seed     := 177
top_apb_read_traffic_hard.dut      := anp_top
top_apb_read_traffic_hard.params   := SOFT_OUTPUT=0
top_apb_read_traffic_hard.plusargs := +case=apb_read_traffic +gap_pct=20 +ready_pct=40 +reg_check +bg_pct=70 +bg_error_pct=20 +bg_pop
top_apb_read_traffic_hard.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_read_traffic --build SOFT_OUTPUT=0

TESTS += top_apb_irq_traffic
top_apb_irq_traffic.f        := dv/top/tb_top.f
top_apb_irq_traffic.top      := tb_top
top_apb_irq_traffic.seed     := 174
top_apb_irq_traffic.dut      := anp_top
top_apb_irq_traffic.plusargs := +case=apb_irq_traffic +gap_pct=20 +ready_pct=50 +reg_check +bg_pct=30 +bg_error_pct=10
top_apb_irq_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_irq_traffic

TESTS += top_apb_reset_access
top_apb_reset_access.f        := dv/top/tb_top.f
top_apb_reset_access.top      := tb_top
top_apb_reset_access.seed     := 175
top_apb_reset_access.dut      := anp_top
top_apb_reset_access.plusargs := +case=apb_reset_access +gap_pct=10 +ready_pct=80
top_apb_reset_access.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_reset_access
# specification gaps: framing in every build, corner K and modulation, slot comparison at
# its bounds, bank capacity, job id wrap and ENABLE cleared in traffic, with m_out idle checks
TESTS += top_frame_mix
top_frame_mix.f           := dv/top/tb_top.f
top_frame_mix.top         := tb_top
top_frame_mix.seed        := 401
top_frame_mix.dut         := anp_top
top_frame_mix.plusargs    := +case=frame_mix +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_frame_mix.gen          = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix

TESTS += top_frame_mix_hard
top_frame_mix_hard.f      := dv/top/tb_top.f
top_frame_mix_hard.top    := tb_top
top_frame_mix_hard.seed   := 402
top_frame_mix_hard.dut    := anp_top
top_frame_mix_hard.params := SOFT_OUTPUT=0
top_frame_mix_hard.plusargs := +case=frame_mix +gap_pct=30 +ready_pct=60 +idle_zero +samp_rate
top_frame_mix_hard.gen     = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix --build SOFT_OUTPUT=0

TESTS += top_frame_mix_llr_w4
top_frame_mix_llr_w4.f    := dv/top/tb_top.f
top_frame_mix_llr_w4.top  := tb_top
top_frame_mix_llr_w4.seed := 403
top_frame_mix_llr_w4.dut  := anp_top
top_frame_mix_llr_w4.params := LLR_W=4
top_frame_mix_llr_w4.plusargs := +case=frame_mix +gap_pct=10 +ready_pct=80 +idle_zero +samp_rate
top_frame_mix_llr_w4.gen   = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix --build LLR_W=4

TESTS += top_frame_mix_no_qam256
top_frame_mix_no_qam256.f := dv/top/tb_top.f
top_frame_mix_no_qam256.top := tb_top
top_frame_mix_no_qam256.seed := 404
top_frame_mix_no_qam256.dut := anp_top
top_frame_mix_no_qam256.params := QAM256=0
top_frame_mix_no_qam256.plusargs := +case=frame_mix +gap_pct=40 +ready_pct=50 +idle_zero +samp_rate
top_frame_mix_no_qam256.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix --build QAM256=0

TESTS += top_frame_mix_one_lane
top_frame_mix_one_lane.f  := dv/top/tb_top.f
top_frame_mix_one_lane.top := tb_top
top_frame_mix_one_lane.seed := 405
top_frame_mix_one_lane.dut := anp_top
top_frame_mix_one_lane.params := NUM_LANES=1
top_frame_mix_one_lane.plusargs := +case=frame_mix +gap_pct=0 +ready_pct=90 +idle_zero +samp_rate
top_frame_mix_one_lane.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix --build NUM_LANES=1

TESTS += top_mod_corners
top_mod_corners.f         := dv/top/tb_top.f
top_mod_corners.top       := tb_top
top_mod_corners.seed      := 406
top_mod_corners.dut       := anp_top
top_mod_corners.plusargs  := +case=mod_corners +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_mod_corners.gen        = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners

TESTS += top_mod_corners_one_lane
top_mod_corners_one_lane.f := dv/top/tb_top.f
top_mod_corners_one_lane.top := tb_top
top_mod_corners_one_lane.seed := 407
top_mod_corners_one_lane.dut := anp_top
top_mod_corners_one_lane.params := NUM_LANES=1
top_mod_corners_one_lane.plusargs := +case=mod_corners +gap_pct=10 +ready_pct=60 +idle_zero +samp_rate
top_mod_corners_one_lane.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build NUM_LANES=1

TESTS += top_mod_corners_hard
top_mod_corners_hard.f    := dv/top/tb_top.f
top_mod_corners_hard.top  := tb_top
top_mod_corners_hard.seed := 408
top_mod_corners_hard.dut  := anp_top
top_mod_corners_hard.params := SOFT_OUTPUT=0
top_mod_corners_hard.plusargs := +case=mod_corners +gap_pct=30 +ready_pct=80 +idle_zero +samp_rate
top_mod_corners_hard.gen   = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build SOFT_OUTPUT=0

TESTS += top_mod_corners_llr_w4
top_mod_corners_llr_w4.f  := dv/top/tb_top.f
top_mod_corners_llr_w4.top := tb_top
top_mod_corners_llr_w4.seed := 409
top_mod_corners_llr_w4.dut := anp_top
top_mod_corners_llr_w4.params := LLR_W=4
top_mod_corners_llr_w4.plusargs := +case=mod_corners +gap_pct=0 +ready_pct=50 +idle_zero +samp_rate
top_mod_corners_llr_w4.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build LLR_W=4

TESTS += top_mod_corners_small
top_mod_corners_small.f   := dv/top/tb_top.f
top_mod_corners_small.top := tb_top
top_mod_corners_small.seed := 410
top_mod_corners_small.dut := anp_top
top_mod_corners_small.params := NUM_LANES=1 KMAX=4 GROUPS_PER_BANK=64
top_mod_corners_small.plusargs := +case=mod_corners +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_mod_corners_small.gen  = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build NUM_LANES=1 --build KMAX=4 --build GROUPS_PER_BANK=64

TESTS += top_build_limits
top_build_limits.f        := dv/top/tb_top.f
top_build_limits.top      := tb_top
top_build_limits.seed     := 411
top_build_limits.dut      := anp_top
top_build_limits.plusargs := +case=build_limits +gap_pct=10 +ready_pct=90 +idle_zero +samp_rate
top_build_limits.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case build_limits

TESTS += top_build_limits_small
top_build_limits_small.f  := dv/top/tb_top.f
top_build_limits_small.top := tb_top
top_build_limits_small.seed := 412
top_build_limits_small.dut := anp_top
top_build_limits_small.params := NUM_LANES=1 KMAX=4 GROUPS_PER_BANK=64
top_build_limits_small.plusargs := +case=build_limits +gap_pct=30 +ready_pct=60 +idle_zero +samp_rate
top_build_limits_small.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case build_limits --build NUM_LANES=1 --build KMAX=4 --build GROUPS_PER_BANK=64

TESTS += top_bank_full_small
top_bank_full_small.f     := dv/top/tb_top.f
top_bank_full_small.top   := tb_top
top_bank_full_small.seed  := 413
top_bank_full_small.dut   := anp_top
top_bank_full_small.params := NUM_LANES=1 KMAX=4 GROUPS_PER_BANK=64
top_bank_full_small.plusargs := +case=bank_full +gap_pct=10 +ready_pct=80 +idle_zero +samp_rate
top_bank_full_small.gen    = python3 dv/top/gen_case.py $(TEST_DIR) --case bank_full --build NUM_LANES=1 --build KMAX=4 --build GROUPS_PER_BANK=64

TESTS += top_bank_full
top_bank_full.f           := dv/top/tb_top.f
top_bank_full.top         := tb_top
top_bank_full.seed        := 414
top_bank_full.dut         := anp_top
top_bank_full.plusargs    := +case=bank_full +gap_pct=5 +ready_pct=90 +idle_zero +samp_rate +stall_cycles=100000
top_bank_full.gen          = python3 dv/top/gen_case.py $(TEST_DIR) --case bank_full

TESTS += top_slot_boundary
top_slot_boundary.f       := dv/top/tb_top.f
top_slot_boundary.top     := tb_top
top_slot_boundary.seed    := 415
top_slot_boundary.dut     := anp_top
top_slot_boundary.plusargs := +case=slot_boundary +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_slot_boundary.gen      = python3 dv/top/gen_case.py $(TEST_DIR) --case slot_boundary

TESTS += top_skip_no_done
top_skip_no_done.f        := dv/top/tb_top.f
top_skip_no_done.top      := tb_top
top_skip_no_done.seed     := 416
top_skip_no_done.dut      := anp_top
top_skip_no_done.plusargs := +case=skip_no_done +gap_pct=30 +ready_pct=60 +idle_zero +samp_rate
top_skip_no_done.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case skip_no_done

TESTS += top_job_id_wrap
top_job_id_wrap.f         := dv/top/tb_top.f
top_job_id_wrap.top       := tb_top
top_job_id_wrap.seed      := 417
top_job_id_wrap.dut       := anp_top
top_job_id_wrap.plusargs  := +case=job_id_wrap +gap_pct=10 +ready_pct=80 +idle_zero +samp_rate
top_job_id_wrap.gen        = python3 dv/top/gen_case.py $(TEST_DIR) --case job_id_wrap

TESTS += top_enable_pause
top_enable_pause.f        := dv/top/tb_top.f
top_enable_pause.top      := tb_top
top_enable_pause.seed     := 418
top_enable_pause.dut      := anp_top
top_enable_pause.plusargs := +case=enable_pause +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_enable_pause.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case enable_pause

TESTS += top_chan_fields
top_chan_fields.f         := dv/top/tb_top.f
top_chan_fields.top       := tb_top
top_chan_fields.seed      := 419
top_chan_fields.dut       := anp_top
top_chan_fields.plusargs  := +case=chan_fields +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_chan_fields.gen        = python3 dv/top/gen_case.py $(TEST_DIR) --case chan_fields

TESTS += top_partial_group
top_partial_group.f       := dv/top/tb_top.f
top_partial_group.top     := tb_top
top_partial_group.seed    := 420
top_partial_group.dut     := anp_top
top_partial_group.plusargs := +case=partial_group +gap_pct=10 +ready_pct=80 +idle_zero +samp_rate
top_partial_group.gen      = python3 dv/top/gen_case.py $(TEST_DIR) --case partial_group

TESTS += top_mod_corners_llr_w5
top_mod_corners_llr_w5.f  := dv/top/tb_top.f
top_mod_corners_llr_w5.top := tb_top
top_mod_corners_llr_w5.seed := 421
top_mod_corners_llr_w5.dut := anp_top
top_mod_corners_llr_w5.params := LLR_W=5
top_mod_corners_llr_w5.plusargs := +case=mod_corners +gap_pct=20 +ready_pct=60 +idle_zero +samp_rate
top_mod_corners_llr_w5.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build LLR_W=5

TESTS += top_mod_corners_kmax2
top_mod_corners_kmax2.f   := dv/top/tb_top.f
top_mod_corners_kmax2.top := tb_top
top_mod_corners_kmax2.seed := 422
top_mod_corners_kmax2.dut := anp_top
top_mod_corners_kmax2.params := KMAX=2
top_mod_corners_kmax2.plusargs := +case=mod_corners +gap_pct=10 +ready_pct=80 +idle_zero +samp_rate
top_mod_corners_kmax2.gen  = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build KMAX=2

TESTS += top_stat_clip_saturation
top_stat_clip_saturation.f := dv/top/tb_top.f
top_stat_clip_saturation.top := tb_top
top_stat_clip_saturation.seed := 423
top_stat_clip_saturation.dut := anp_top
top_stat_clip_saturation.plusargs := +case=stat_clip_saturation +gap_pct=5 +ready_pct=90 +idle_zero +samp_rate
top_stat_clip_saturation.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case stat_clip_saturation

TESTS += top_frame_chain
top_frame_chain.f         := dv/top/tb_top.f
top_frame_chain.top       := tb_top
top_frame_chain.seed      := 424
top_frame_chain.dut       := anp_top
top_frame_chain.plusargs  := +case=frame_chain +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_frame_chain.gen        = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chain

TESTS += top_frame_chain_one_lane
top_frame_chain_one_lane.f := dv/top/tb_top.f
top_frame_chain_one_lane.top := tb_top
top_frame_chain_one_lane.seed := 425
top_frame_chain_one_lane.dut := anp_top
top_frame_chain_one_lane.params := NUM_LANES=1
top_frame_chain_one_lane.plusargs := +case=frame_chain +gap_pct=0 +ready_pct=50 +idle_zero +samp_rate
top_frame_chain_one_lane.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_chain --build NUM_LANES=1

TESTS += top_commit_at_start
top_commit_at_start.f     := dv/top/tb_top.f
top_commit_at_start.top   := tb_top
top_commit_at_start.seed  := 426
top_commit_at_start.dut   := anp_top
top_commit_at_start.plusargs := +case=commit_at_start +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_commit_at_start.gen    = python3 dv/top/gen_case.py $(TEST_DIR) --case commit_at_start

# statistics push and pop in one cycle, bank release, ENABLE edges, the largest bank and resets
# that cut an access with jobs in flight
TESTS += top_stat_push_pop
top_stat_push_pop.f       := dv/top/tb_top.f
top_stat_push_pop.top     := tb_top
top_stat_push_pop.seed    := 427
top_stat_push_pop.dut     := anp_top
top_stat_push_pop.plusargs := +case=stat_push_pop +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_stat_push_pop.gen      = python3 dv/top/gen_case.py $(TEST_DIR) --case stat_push_pop

TESTS += top_bank_release
top_bank_release.f        := dv/top/tb_top.f
top_bank_release.top      := tb_top
top_bank_release.seed     := 428
top_bank_release.dut      := anp_top
top_bank_release.plusargs := +case=bank_release +gap_pct=0 +ready_pct=100 +idle_zero +samp_rate
top_bank_release.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case bank_release

TESTS += top_enable_edges
top_enable_edges.f        := dv/top/tb_top.f
top_enable_edges.top      := tb_top
top_enable_edges.seed     := 429
top_enable_edges.dut      := anp_top
top_enable_edges.plusargs := +case=enable_edges +gap_pct=0 +ready_pct=80 +idle_zero +samp_rate
top_enable_edges.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case enable_edges

TESTS += top_build_limits_groups_max
top_build_limits_groups_max.f := dv/top/tb_top.f
top_build_limits_groups_max.top := tb_top
top_build_limits_groups_max.seed := 430
top_build_limits_groups_max.dut := anp_top
top_build_limits_groups_max.params := GROUPS_PER_BANK=65536
top_build_limits_groups_max.plusargs := +case=build_limits +gap_pct=10 +ready_pct=90 +idle_zero +samp_rate
top_build_limits_groups_max.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case build_limits --build GROUPS_PER_BANK=65536

TESTS += top_reset_access_traffic
top_reset_access_traffic.f := dv/top/tb_top.f
top_reset_access_traffic.top := tb_top
top_reset_access_traffic.seed := 431
top_reset_access_traffic.dut := anp_top
top_reset_access_traffic.plusargs := +case=reset_access_traffic +gap_pct=10 +ready_pct=80
top_reset_access_traffic.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_access_traffic

TESTS += top_reset_access_qr
top_reset_access_qr.f := dv/top/tb_top.f
top_reset_access_qr.top := tb_top
top_reset_access_qr.seed := 432
top_reset_access_qr.dut := anp_top
top_reset_access_qr.plusargs := +case=reset_access_qr +gap_pct=10 +ready_pct=80 +idle_zero
top_reset_access_qr.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_access_qr

TESTS += top_reset_access_chan_stage
top_reset_access_chan_stage.f := dv/top/tb_top.f
top_reset_access_chan_stage.top := tb_top
top_reset_access_chan_stage.seed := 433
top_reset_access_chan_stage.dut := anp_top
top_reset_access_chan_stage.plusargs := +case=reset_access_chan_stage +gap_pct=10 +ready_pct=80 +idle_zero
top_reset_access_chan_stage.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_access_chan_stage

TESTS += top_reset_access_enable_held
top_reset_access_enable_held.f := dv/top/tb_top.f
top_reset_access_enable_held.top := tb_top
top_reset_access_enable_held.seed := 434
top_reset_access_enable_held.dut := anp_top
top_reset_access_enable_held.plusargs := +case=reset_access_enable_held +gap_pct=10 +ready_pct=80 +idle_zero
top_reset_access_enable_held.gen = python3 dv/top/gen_case.py $(TEST_DIR) --case reset_access_enable_held

# default build with the RAMs on macro models
TESTS += top_random_4layer_macros
top_random_4layer_macros.f        := dv/top/tb_top_macros.f
top_random_4layer_macros.top      := tb_top
top_random_4layer_macros.seed     := 427
top_random_4layer_macros.dut      := anp_top
top_random_4layer_macros.plusargs := +case=random_4layer +gap_pct=10 +ready_pct=90
top_random_4layer_macros.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case random_4layer

TESTS += top_back_to_back_macros
top_back_to_back_macros.f        := dv/top/tb_top_macros.f
top_back_to_back_macros.top      := tb_top
top_back_to_back_macros.seed     := 428
top_back_to_back_macros.dut      := anp_top
top_back_to_back_macros.plusargs := +case=back_to_back +gap_pct=20 +ready_pct=70
top_back_to_back_macros.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case back_to_back

# 1024-qam build
TESTS += top_q1024_random_k16
top_q1024_random_k16.f        := dv/top/tb_top.f
top_q1024_random_k16.top      := tb_top
top_q1024_random_k16.seed     := 901
top_q1024_random_k16.dut      := anp_top
top_q1024_random_k16.params   := QAM1024=1
top_q1024_random_k16.plusargs := +case=q1024_random_k16 +gap_pct=20 +ready_pct=70
top_q1024_random_k16.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_random_k16 --build QAM1024=1

TESTS += top_q1024_random_k32
top_q1024_random_k32.f        := dv/top/tb_top.f
top_q1024_random_k32.top      := tb_top
top_q1024_random_k32.seed     := 902
top_q1024_random_k32.dut      := anp_top
top_q1024_random_k32.params   := QAM1024=1
top_q1024_random_k32.plusargs := +case=q1024_random_k32 +gap_pct=0 +ready_pct=100
top_q1024_random_k32.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_random_k32 --build QAM1024=1

TESTS += top_q1024_k1
top_q1024_k1.f        := dv/top/tb_top.f
top_q1024_k1.top      := tb_top
top_q1024_k1.seed     := 903
top_q1024_k1.dut      := anp_top
top_q1024_k1.params   := QAM1024=1
top_q1024_k1.plusargs := +case=q1024_k1 +gap_pct=10 +ready_pct=90
top_q1024_k1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_k1 --build QAM1024=1

TESTS += top_q1024_k_large
top_q1024_k_large.f        := dv/top/tb_top.f
top_q1024_k_large.top      := tb_top
top_q1024_k_large.seed     := 904
top_q1024_k_large.dut      := anp_top
top_q1024_k_large.params   := QAM1024=1
top_q1024_k_large.plusargs := +case=q1024_k_large +gap_pct=20 +ready_pct=70
top_q1024_k_large.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_k_large --build QAM1024=1

TESTS += top_q1024_mixed
top_q1024_mixed.f        := dv/top/tb_top.f
top_q1024_mixed.top      := tb_top
top_q1024_mixed.seed     := 905
top_q1024_mixed.dut      := anp_top
top_q1024_mixed.params   := QAM1024=1
top_q1024_mixed.plusargs := +case=q1024_mixed +gap_pct=10 +ready_pct=90
top_q1024_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_mixed --build QAM1024=1

TESTS += top_q1024_job_change
top_q1024_job_change.f        := dv/top/tb_top.f
top_q1024_job_change.top      := tb_top
top_q1024_job_change.seed     := 906
top_q1024_job_change.dut      := anp_top
top_q1024_job_change.params   := QAM1024=1
top_q1024_job_change.plusargs := +case=q1024_job_change +gap_pct=0 +ready_pct=25 +change_min=8
top_q1024_job_change.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_job_change --build QAM1024=1

TESTS += top_q1024_zero_channel
top_q1024_zero_channel.f        := dv/top/tb_top.f
top_q1024_zero_channel.top      := tb_top
top_q1024_zero_channel.seed     := 907
top_q1024_zero_channel.dut      := anp_top
top_q1024_zero_channel.params   := QAM1024=1
top_q1024_zero_channel.plusargs := +case=q1024_zero_channel +gap_pct=10 +ready_pct=90
top_q1024_zero_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_zero_channel --build QAM1024=1

TESTS += top_q1024_weak_channel
top_q1024_weak_channel.f        := dv/top/tb_top.f
top_q1024_weak_channel.top      := tb_top
top_q1024_weak_channel.seed     := 924
top_q1024_weak_channel.dut      := anp_top
top_q1024_weak_channel.params   := QAM1024=1
top_q1024_weak_channel.plusargs := +case=q1024_weak_channel +gap_pct=10 +ready_pct=40
top_q1024_weak_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_weak_channel --build QAM1024=1

TESTS += top_q1024_rank_deficient
top_q1024_rank_deficient.f        := dv/top/tb_top.f
top_q1024_rank_deficient.top      := tb_top
top_q1024_rank_deficient.seed     := 908
top_q1024_rank_deficient.dut      := anp_top
top_q1024_rank_deficient.params   := QAM1024=1
top_q1024_rank_deficient.plusargs := +case=q1024_rank_deficient +gap_pct=20 +ready_pct=70
top_q1024_rank_deficient.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_rank_deficient --build QAM1024=1

TESTS += top_q1024_saturated_ped
top_q1024_saturated_ped.f        := dv/top/tb_top.f
top_q1024_saturated_ped.top      := tb_top
top_q1024_saturated_ped.seed     := 909
top_q1024_saturated_ped.dut      := anp_top
top_q1024_saturated_ped.params   := QAM1024=1
top_q1024_saturated_ped.plusargs := +case=q1024_saturated_ped +gap_pct=0 +ready_pct=100
top_q1024_saturated_ped.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_saturated_ped --build QAM1024=1

TESTS += top_q1024_correlated
top_q1024_correlated.f        := dv/top/tb_top.f
top_q1024_correlated.top      := tb_top
top_q1024_correlated.seed     := 910
top_q1024_correlated.dut      := anp_top
top_q1024_correlated.params   := QAM1024=1
top_q1024_correlated.plusargs := +case=q1024_correlated +gap_pct=10 +ready_pct=90
top_q1024_correlated.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_correlated --build QAM1024=1

TESTS += top_q1024_snr45
top_q1024_snr45.f        := dv/top/tb_top.f
top_q1024_snr45.top      := tb_top
top_q1024_snr45.seed     := 911
top_q1024_snr45.dut      := anp_top
top_q1024_snr45.params   := QAM1024=1
top_q1024_snr45.plusargs := +case=q1024_snr45 +gap_pct=20 +ready_pct=70
top_q1024_snr45.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_snr45 --build QAM1024=1

TESTS += top_q1024_throughput
top_q1024_throughput.f        := dv/top/tb_top.f
top_q1024_throughput.top      := tb_top
top_q1024_throughput.seed     := 912
top_q1024_throughput.dut      := anp_top
top_q1024_throughput.params   := QAM1024=1
top_q1024_throughput.plusargs := +case=q1024_throughput +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4
top_q1024_throughput.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_throughput --build QAM1024=1

TESTS += top_q1024_throughput_paced
top_q1024_throughput_paced.f        := dv/top/tb_top.f
top_q1024_throughput_paced.top      := tb_top
top_q1024_throughput_paced.seed     := 913
top_q1024_throughput_paced.dut      := anp_top
top_q1024_throughput_paced.params   := QAM1024=1
top_q1024_throughput_paced.plusargs := +case=q1024_throughput +gap_pct=0 +samp_period=4 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_q1024_throughput_paced.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_throughput --build QAM1024=1

TESTS += top_q1024_latency_late_channel
top_q1024_latency_late_channel.f        := dv/top/tb_top.f
top_q1024_latency_late_channel.top      := tb_top
top_q1024_latency_late_channel.seed     := 914
top_q1024_latency_late_channel.dut      := anp_top
top_q1024_latency_late_channel.params   := QAM1024=1
top_q1024_latency_late_channel.plusargs := +case=q1024_latency_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_q1024_latency_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_latency_late_channel --build QAM1024=1

TESTS += top_q1024_basic
top_q1024_basic.f        := dv/top/tb_top.f
top_q1024_basic.top      := tb_top
top_q1024_basic.seed     := 915
top_q1024_basic.dut      := anp_top
top_q1024_basic.params   := QAM1024=1
top_q1024_basic.plusargs := +case=basic +gap_pct=20 +ready_pct=70
top_q1024_basic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case basic --build QAM1024=1

TESTS += top_q1024_frame_mix
top_q1024_frame_mix.f        := dv/top/tb_top.f
top_q1024_frame_mix.top      := tb_top
top_q1024_frame_mix.seed     := 916
top_q1024_frame_mix.dut      := anp_top
top_q1024_frame_mix.params   := QAM1024=1
top_q1024_frame_mix.plusargs := +case=frame_mix +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_q1024_frame_mix.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix --build QAM1024=1

TESTS += top_q1024_mod_corners
top_q1024_mod_corners.f        := dv/top/tb_top.f
top_q1024_mod_corners.top      := tb_top
top_q1024_mod_corners.seed     := 917
top_q1024_mod_corners.dut      := anp_top
top_q1024_mod_corners.params   := QAM1024=1
top_q1024_mod_corners.plusargs := +case=mod_corners +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_q1024_mod_corners.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mod_corners --build QAM1024=1

TESTS += top_q1024_apb_read_traffic
top_q1024_apb_read_traffic.f        := dv/top/tb_top.f
top_q1024_apb_read_traffic.top      := tb_top
top_q1024_apb_read_traffic.seed     := 918
top_q1024_apb_read_traffic.dut      := anp_top
top_q1024_apb_read_traffic.params   := QAM1024=1
top_q1024_apb_read_traffic.plusargs := +case=apb_read_traffic +gap_pct=30 +ready_pct=50 +reg_check +bg_pct=60 +bg_error_pct=10 +bg_pop
top_q1024_apb_read_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_read_traffic --build QAM1024=1

TESTS += top_q1024_cfg3
top_q1024_cfg3.f        := dv/top/tb_top.f
top_q1024_cfg3.top      := tb_top
top_q1024_cfg3.seed     := 919
top_q1024_cfg3.dut      := anp_top
top_q1024_cfg3.params   := QAM1024=1
top_q1024_cfg3.plusargs := +case=cfg3 +gap_pct=0 +ready_pct=100
top_q1024_cfg3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case cfg3 --build QAM1024=1

TESTS += top_q1024_ped_unit
top_q1024_ped_unit.f        := dv/top/tb_top.f
top_q1024_ped_unit.top      := tb_top
top_q1024_ped_unit.seed     := 921
top_q1024_ped_unit.dut      := anp_top
top_q1024_ped_unit.params   := QAM1024=1
top_q1024_ped_unit.plusargs := +case=q1024_ped_unit +gap_pct=10 +ready_pct=80
top_q1024_ped_unit.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_ped_unit --build QAM1024=1

TESTS += top_q1024_random_cfg
top_q1024_random_cfg.f        := dv/top/tb_top.f
top_q1024_random_cfg.top      := tb_top
top_q1024_random_cfg.seed     := 923
top_q1024_random_cfg.dut      := anp_top
top_q1024_random_cfg.params   := QAM1024=1
top_q1024_random_cfg.plusargs := +case=q1024_random_cfg +gap_pct=20 +ready_pct=60
top_q1024_random_cfg.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case q1024_random_cfg --build QAM1024=1

# CFG3 and BUILD1 in the default build
TESTS += top_cfg3
top_cfg3.f        := dv/top/tb_top.f
top_cfg3.top      := tb_top
top_cfg3.seed     := 920
top_cfg3.dut      := anp_top
top_cfg3.plusargs := +case=cfg3 +gap_pct=10 +ready_pct=90
top_cfg3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case cfg3

# release 1.0 registers only, in the default build
TESTS += top_release_regs
top_release_regs.f        := dv/top/tb_top.f
top_release_regs.top      := tb_top
top_release_regs.seed     := 922
top_release_regs.dut      := anp_top
top_release_regs.plusargs := +case=release_regs +gap_pct=20 +ready_pct=70 +idle_zero
top_release_regs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case release_regs

# 8-layer build
TESTS += top_l8_random_k16
top_l8_random_k16.f        := dv/top/tb_top.f
top_l8_random_k16.top      := tb_top
top_l8_random_k16.seed     := 1001
top_l8_random_k16.dut      := anp_top
top_l8_random_k16.params   := LAYERS_MAX=8
top_l8_random_k16.plusargs := +case=l8_random_k16 +gap_pct=20 +ready_pct=70
top_l8_random_k16.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_random_k16 --build LAYERS_MAX=8

TESTS += top_l8_random_k32
top_l8_random_k32.f        := dv/top/tb_top.f
top_l8_random_k32.top      := tb_top
top_l8_random_k32.seed     := 1002
top_l8_random_k32.dut      := anp_top
top_l8_random_k32.params   := LAYERS_MAX=8
top_l8_random_k32.plusargs := +case=l8_random_k32 +gap_pct=0 +ready_pct=100
top_l8_random_k32.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_random_k32 --build LAYERS_MAX=8

TESTS += top_l8_mixed
top_l8_mixed.f        := dv/top/tb_top.f
top_l8_mixed.top      := tb_top
top_l8_mixed.seed     := 1003
top_l8_mixed.dut      := anp_top
top_l8_mixed.params   := LAYERS_MAX=8
top_l8_mixed.plusargs := +case=l8_mixed +gap_pct=10 +ready_pct=90
top_l8_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_mixed --build LAYERS_MAX=8

TESTS += top_l8_layers
top_l8_layers.f        := dv/top/tb_top.f
top_l8_layers.top      := tb_top
top_l8_layers.seed     := 1004
top_l8_layers.dut      := anp_top
top_l8_layers.params   := LAYERS_MAX=8
top_l8_layers.plusargs := +case=l8_layers +gap_pct=20 +ready_pct=70
top_l8_layers.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_layers --build LAYERS_MAX=8

TESTS += top_l8_k1_clip
top_l8_k1_clip.f        := dv/top/tb_top.f
top_l8_k1_clip.top      := tb_top
top_l8_k1_clip.seed     := 1005
top_l8_k1_clip.dut      := anp_top
top_l8_k1_clip.params   := LAYERS_MAX=8
top_l8_k1_clip.plusargs := +case=l8_k1_clip +gap_pct=10 +ready_pct=90 +idle_zero
top_l8_k1_clip.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_k1_clip --build LAYERS_MAX=8

TESTS += top_l8_rank_deficient
top_l8_rank_deficient.f        := dv/top/tb_top.f
top_l8_rank_deficient.top      := tb_top
top_l8_rank_deficient.seed     := 1006
top_l8_rank_deficient.dut      := anp_top
top_l8_rank_deficient.params   := LAYERS_MAX=8
top_l8_rank_deficient.plusargs := +case=l8_rank_deficient +gap_pct=20 +ready_pct=70
top_l8_rank_deficient.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_rank_deficient --build LAYERS_MAX=8

TESTS += top_l8_zero_channel
top_l8_zero_channel.f        := dv/top/tb_top.f
top_l8_zero_channel.top      := tb_top
top_l8_zero_channel.seed     := 1007
top_l8_zero_channel.dut      := anp_top
top_l8_zero_channel.params   := LAYERS_MAX=8
top_l8_zero_channel.plusargs := +case=l8_zero_channel +gap_pct=10 +ready_pct=90
top_l8_zero_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_zero_channel --build LAYERS_MAX=8

TESTS += top_l8_correlated
top_l8_correlated.f        := dv/top/tb_top.f
top_l8_correlated.top      := tb_top
top_l8_correlated.seed     := 1008
top_l8_correlated.dut      := anp_top
top_l8_correlated.params   := LAYERS_MAX=8
top_l8_correlated.plusargs := +case=l8_correlated +gap_pct=10 +ready_pct=90
top_l8_correlated.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_correlated --build LAYERS_MAX=8

TESTS += top_l8_job_change
top_l8_job_change.f        := dv/top/tb_top.f
top_l8_job_change.top      := tb_top
top_l8_job_change.seed     := 1009
top_l8_job_change.dut      := anp_top
top_l8_job_change.params   := LAYERS_MAX=8
top_l8_job_change.plusargs := +case=l8_job_change +gap_pct=0 +ready_pct=25 +change_min=8
top_l8_job_change.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_job_change --build LAYERS_MAX=8

TESTS += top_l8_frame_group
top_l8_frame_group.f        := dv/top/tb_top.f
top_l8_frame_group.top      := tb_top
top_l8_frame_group.seed     := 1010
top_l8_frame_group.dut      := anp_top
top_l8_frame_group.params   := LAYERS_MAX=8
top_l8_frame_group.plusargs := +case=l8_frame_group +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_l8_frame_group.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_frame_group --build LAYERS_MAX=8

TESTS += top_l8_frame_mix
top_l8_frame_mix.f        := dv/top/tb_top.f
top_l8_frame_mix.top      := tb_top
top_l8_frame_mix.seed     := 1011
top_l8_frame_mix.dut      := anp_top
top_l8_frame_mix.params   := LAYERS_MAX=8
top_l8_frame_mix.plusargs := +case=frame_mix +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_l8_frame_mix.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case frame_mix --build LAYERS_MAX=8

TESTS += top_l8_reset_chan
top_l8_reset_chan.f        := dv/top/tb_top.f
top_l8_reset_chan.top      := tb_top
top_l8_reset_chan.seed     := 1012
top_l8_reset_chan.dut      := anp_top
top_l8_reset_chan.params   := LAYERS_MAX=8
top_l8_reset_chan.plusargs := +case=l8_reset_chan +gap_pct=20 +ready_pct=70
top_l8_reset_chan.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_reset_chan --build LAYERS_MAX=8

TESTS += top_l8_reset_samp
top_l8_reset_samp.f        := dv/top/tb_top.f
top_l8_reset_samp.top      := tb_top
top_l8_reset_samp.seed     := 1013
top_l8_reset_samp.dut      := anp_top
top_l8_reset_samp.params   := LAYERS_MAX=8
top_l8_reset_samp.plusargs := +case=l8_reset_samp +gap_pct=10 +ready_pct=80
top_l8_reset_samp.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_reset_samp --build LAYERS_MAX=8

TESTS += top_l8_layers_commit
top_l8_layers_commit.f        := dv/top/tb_top.f
top_l8_layers_commit.top      := tb_top
top_l8_layers_commit.seed     := 1014
top_l8_layers_commit.dut      := anp_top
top_l8_layers_commit.params   := LAYERS_MAX=8
top_l8_layers_commit.plusargs := +case=layers_commit +gap_pct=10 +ready_pct=90 +idle_zero
top_l8_layers_commit.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case layers_commit --build LAYERS_MAX=8

TESTS += top_l8_apb_read_traffic
top_l8_apb_read_traffic.f        := dv/top/tb_top.f
top_l8_apb_read_traffic.top      := tb_top
top_l8_apb_read_traffic.seed     := 1015
top_l8_apb_read_traffic.dut      := anp_top
top_l8_apb_read_traffic.params   := LAYERS_MAX=8
top_l8_apb_read_traffic.plusargs := +case=apb_read_traffic +gap_pct=30 +ready_pct=50 +reg_check +bg_pct=60 +bg_error_pct=10 +bg_pop
top_l8_apb_read_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_read_traffic --build LAYERS_MAX=8

TESTS += top_l8_basic_one_lane
top_l8_basic_one_lane.f        := dv/top/tb_top.f
top_l8_basic_one_lane.top      := tb_top
top_l8_basic_one_lane.seed     := 1016
top_l8_basic_one_lane.dut      := anp_top
top_l8_basic_one_lane.params   := NUM_LANES=1 LAYERS_MAX=8
top_l8_basic_one_lane.plusargs := +case=l8_basic +gap_pct=20 +ready_pct=70
top_l8_basic_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_basic --build NUM_LANES=1 --build LAYERS_MAX=8

TESTS += top_l8_basic_hard
top_l8_basic_hard.f        := dv/top/tb_top.f
top_l8_basic_hard.top      := tb_top
top_l8_basic_hard.seed     := 1017
top_l8_basic_hard.dut      := anp_top
top_l8_basic_hard.params   := SOFT_OUTPUT=0 LAYERS_MAX=8
top_l8_basic_hard.plusargs := +case=l8_basic +gap_pct=20 +ready_pct=70
top_l8_basic_hard.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_basic --build SOFT_OUTPUT=0 --build LAYERS_MAX=8

TESTS += top_l8_basic_no_qam256
top_l8_basic_no_qam256.f        := dv/top/tb_top.f
top_l8_basic_no_qam256.top      := tb_top
top_l8_basic_no_qam256.seed     := 1018
top_l8_basic_no_qam256.dut      := anp_top
top_l8_basic_no_qam256.params   := QAM256=0 LAYERS_MAX=8
top_l8_basic_no_qam256.plusargs := +case=l8_basic +gap_pct=20 +ready_pct=70
top_l8_basic_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_basic --build QAM256=0 --build LAYERS_MAX=8

TESTS += top_l8_basic_llr_w4
top_l8_basic_llr_w4.f        := dv/top/tb_top.f
top_l8_basic_llr_w4.top      := tb_top
top_l8_basic_llr_w4.seed     := 1019
top_l8_basic_llr_w4.dut      := anp_top
top_l8_basic_llr_w4.params   := LLR_W=4 LAYERS_MAX=8
top_l8_basic_llr_w4.plusargs := +case=l8_basic +gap_pct=20 +ready_pct=70
top_l8_basic_llr_w4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_basic --build LLR_W=4 --build LAYERS_MAX=8

TESTS += top_l8_basic_kmax4
top_l8_basic_kmax4.f        := dv/top/tb_top.f
top_l8_basic_kmax4.top      := tb_top
top_l8_basic_kmax4.seed     := 1020
top_l8_basic_kmax4.dut      := anp_top
top_l8_basic_kmax4.params   := KMAX=4 LAYERS_MAX=8
top_l8_basic_kmax4.plusargs := +case=l8_basic +gap_pct=20 +ready_pct=70
top_l8_basic_kmax4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_basic --build KMAX=4 --build LAYERS_MAX=8

# K=3 and K=4 at the rotation unit's rate, group size 12, with the issue interval at most 2 cycles
TESTS += top_l8_full_rate_k3
top_l8_full_rate_k3.f        := dv/top/tb_top.f
top_l8_full_rate_k3.top      := tb_top
top_l8_full_rate_k3.seed     := 1021
top_l8_full_rate_k3.dut      := anp_top
top_l8_full_rate_k3.params   := LAYERS_MAX=8
top_l8_full_rate_k3.plusargs := +case=l8_full_rate_k3 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_l8_full_rate_k3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_full_rate_k3 --build LAYERS_MAX=8

TESTS += top_l8_full_rate_k4
top_l8_full_rate_k4.f        := dv/top/tb_top.f
top_l8_full_rate_k4.top      := tb_top
top_l8_full_rate_k4.seed     := 1022
top_l8_full_rate_k4.dut      := anp_top
top_l8_full_rate_k4.params   := LAYERS_MAX=8
top_l8_full_rate_k4.plusargs := +case=l8_full_rate_k4 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_l8_full_rate_k4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_full_rate_k4 --build LAYERS_MAX=8

# K=8 on two lanes and K=4 on one lane in the 8-layer builds
TESTS += top_l8_rate_k8
top_l8_rate_k8.f        := dv/top/tb_top.f
top_l8_rate_k8.top      := tb_top
top_l8_rate_k8.seed     := 1301
top_l8_rate_k8.dut      := anp_top
top_l8_rate_k8.params   := LAYERS_MAX=8
top_l8_rate_k8.plusargs := +case=l8_rate_k8 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_l8_rate_k8.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_rate_k8 --build LAYERS_MAX=8

TESTS += top_prior_l8_q1024_rate_k8
top_prior_l8_q1024_rate_k8.f        := dv/top/tb_top.f
top_prior_l8_q1024_rate_k8.top      := tb_top
top_prior_l8_q1024_rate_k8.seed     := 1302
top_prior_l8_q1024_rate_k8.dut      := anp_top
top_prior_l8_q1024_rate_k8.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_q1024_rate_k8.plusargs := +case=prior_l8_rate_k8 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_prior_l8_q1024_rate_k8.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_rate_k8 --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_l8_full_rate_k4_one_lane
top_l8_full_rate_k4_one_lane.f        := dv/top/tb_top.f
top_l8_full_rate_k4_one_lane.top      := tb_top
top_l8_full_rate_k4_one_lane.seed     := 1303
top_l8_full_rate_k4_one_lane.dut      := anp_top
top_l8_full_rate_k4_one_lane.params   := NUM_LANES=1 LAYERS_MAX=8
top_l8_full_rate_k4_one_lane.plusargs := +case=l8_full_rate_k4 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_l8_full_rate_k4_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_full_rate_k4 --build NUM_LANES=1 --build LAYERS_MAX=8

TESTS += top_l8_rate_k2_one_lane
top_l8_rate_k2_one_lane.f        := dv/top/tb_top.f
top_l8_rate_k2_one_lane.top      := tb_top
top_l8_rate_k2_one_lane.seed     := 1305
top_l8_rate_k2_one_lane.dut      := anp_top
top_l8_rate_k2_one_lane.params   := NUM_LANES=1 LAYERS_MAX=8
top_l8_rate_k2_one_lane.plusargs := +case=l8_rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_l8_rate_k2_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_rate_k2 --build NUM_LANES=1 --build LAYERS_MAX=8

# 8 layers of 256-QAM at K=16 with one RE offered every 4 cycles, and a 4-layer job in the same build
TESTS += top_l8_throughput_paced
top_l8_throughput_paced.f        := dv/top/tb_top.f
top_l8_throughput_paced.top      := tb_top
top_l8_throughput_paced.seed     := 1023
top_l8_throughput_paced.dut      := anp_top
top_l8_throughput_paced.params   := LAYERS_MAX=8
top_l8_throughput_paced.plusargs := +case=l8_throughput +gap_pct=0 +samp_period=4 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_l8_throughput_paced.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_throughput --build LAYERS_MAX=8

TESTS += top_l8_throughput_two_jobs
top_l8_throughput_two_jobs.f        := dv/top/tb_top.f
top_l8_throughput_two_jobs.top      := tb_top
top_l8_throughput_two_jobs.seed     := 1024
top_l8_throughput_two_jobs.dut      := anp_top
top_l8_throughput_two_jobs.params   := LAYERS_MAX=8
top_l8_throughput_two_jobs.plusargs := +case=l8_throughput_two_jobs +gap_pct=0 +samp_period=4 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free +chan_stall_free
top_l8_throughput_two_jobs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_throughput_two_jobs --build LAYERS_MAX=8

TESTS += top_l8_latency_4layer
top_l8_latency_4layer.f        := dv/top/tb_top.f
top_l8_latency_4layer.top      := tb_top
top_l8_latency_4layer.seed     := 1025
top_l8_latency_4layer.dut      := anp_top
top_l8_latency_4layer.params   := LAYERS_MAX=8
top_l8_latency_4layer.plusargs := +case=l8_latency_4layer +gap_pct=0 +samp_period=4 +ready_pct=100 +measure +latency_limit=380 +stall_free
top_l8_latency_4layer.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_latency_4layer --build LAYERS_MAX=8

# jobs of 1 to 4 layers, one case file and one expected file for both builds of each pair
TESTS += top_same_jobs
top_same_jobs.f        := dv/top/tb_top.f
top_same_jobs.top      := tb_top
top_same_jobs.seed     := 1026
top_same_jobs.dut      := anp_top
top_same_jobs.plusargs := +case=same_jobs +gap_pct=20 +ready_pct=70
top_same_jobs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case same_jobs --same-as LAYERS_MAX=8

TESTS += top_l8_same_jobs
top_l8_same_jobs.f        := dv/top/tb_top.f
top_l8_same_jobs.top      := tb_top
top_l8_same_jobs.seed     := 1027
top_l8_same_jobs.dut      := anp_top
top_l8_same_jobs.params   := LAYERS_MAX=8
top_l8_same_jobs.plusargs := +case=same_jobs +gap_pct=20 +ready_pct=70 +case_layers_max=4
top_l8_same_jobs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case same_jobs --same-as LAYERS_MAX=8

TESTS += top_q1024_same_jobs
top_q1024_same_jobs.f        := dv/top/tb_top.f
top_q1024_same_jobs.top      := tb_top
top_q1024_same_jobs.seed     := 1028
top_q1024_same_jobs.dut      := anp_top
top_q1024_same_jobs.params   := QAM1024=1
top_q1024_same_jobs.plusargs := +case=same_jobs +gap_pct=10 +ready_pct=80
top_q1024_same_jobs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case same_jobs --build QAM1024=1 --same-as LAYERS_MAX=8

TESTS += top_l8_q1024_same_jobs
top_l8_q1024_same_jobs.f        := dv/top/tb_top.f
top_l8_q1024_same_jobs.top      := tb_top
top_l8_q1024_same_jobs.seed     := 1029
top_l8_q1024_same_jobs.dut      := anp_top
top_l8_q1024_same_jobs.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_same_jobs.plusargs := +case=same_jobs +gap_pct=10 +ready_pct=80 +case_layers_max=4
top_l8_q1024_same_jobs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case same_jobs --build QAM1024=1 --same-as LAYERS_MAX=8

# more than 4 layers refused in the default build
TESTS += top_layers_commit
top_layers_commit.f        := dv/top/tb_top.f
top_layers_commit.top      := tb_top
top_layers_commit.seed     := 1030
top_layers_commit.dut      := anp_top
top_layers_commit.plusargs := +case=layers_commit +gap_pct=10 +ready_pct=90 +idle_zero
top_layers_commit.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case layers_commit

# 8-layer build with 1024-QAM
TESTS += top_l8_q1024_random_k16
top_l8_q1024_random_k16.f        := dv/top/tb_top.f
top_l8_q1024_random_k16.top      := tb_top
top_l8_q1024_random_k16.seed     := 1031
top_l8_q1024_random_k16.dut      := anp_top
top_l8_q1024_random_k16.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_random_k16.plusargs := +case=l8_random_k16 +gap_pct=20 +ready_pct=70
top_l8_q1024_random_k16.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_random_k16 --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_mixed
top_l8_q1024_mixed.f        := dv/top/tb_top.f
top_l8_q1024_mixed.top      := tb_top
top_l8_q1024_mixed.seed     := 1032
top_l8_q1024_mixed.dut      := anp_top
top_l8_q1024_mixed.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_mixed.plusargs := +case=l8_mixed +gap_pct=10 +ready_pct=90
top_l8_q1024_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_mixed --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_layers
top_l8_q1024_layers.f        := dv/top/tb_top.f
top_l8_q1024_layers.top      := tb_top
top_l8_q1024_layers.seed     := 1033
top_l8_q1024_layers.dut      := anp_top
top_l8_q1024_layers.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_layers.plusargs := +case=l8_layers +gap_pct=20 +ready_pct=70
top_l8_q1024_layers.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_layers --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_k1_clip
top_l8_q1024_k1_clip.f        := dv/top/tb_top.f
top_l8_q1024_k1_clip.top      := tb_top
top_l8_q1024_k1_clip.seed     := 1034
top_l8_q1024_k1_clip.dut      := anp_top
top_l8_q1024_k1_clip.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_k1_clip.plusargs := +case=l8_k1_clip +gap_pct=10 +ready_pct=90 +idle_zero
top_l8_q1024_k1_clip.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_k1_clip --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_correlated
top_l8_q1024_correlated.f        := dv/top/tb_top.f
top_l8_q1024_correlated.top      := tb_top
top_l8_q1024_correlated.seed     := 1035
top_l8_q1024_correlated.dut      := anp_top
top_l8_q1024_correlated.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_correlated.plusargs := +case=l8_correlated +gap_pct=10 +ready_pct=90
top_l8_q1024_correlated.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_correlated --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_job_change
top_l8_q1024_job_change.f        := dv/top/tb_top.f
top_l8_q1024_job_change.top      := tb_top
top_l8_q1024_job_change.seed     := 1036
top_l8_q1024_job_change.dut      := anp_top
top_l8_q1024_job_change.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_job_change.plusargs := +case=l8_job_change +gap_pct=0 +ready_pct=25 +change_min=8
top_l8_q1024_job_change.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_job_change --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_frame_group
top_l8_q1024_frame_group.f        := dv/top/tb_top.f
top_l8_q1024_frame_group.top      := tb_top
top_l8_q1024_frame_group.seed     := 1037
top_l8_q1024_frame_group.dut      := anp_top
top_l8_q1024_frame_group.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_frame_group.plusargs := +case=l8_frame_group +gap_pct=20 +ready_pct=70 +idle_zero +samp_rate
top_l8_q1024_frame_group.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_frame_group --build QAM1024=1 --build LAYERS_MAX=8

TESTS += top_l8_q1024_rank_deficient
top_l8_q1024_rank_deficient.f        := dv/top/tb_top.f
top_l8_q1024_rank_deficient.top      := tb_top
top_l8_q1024_rank_deficient.seed     := 1038
top_l8_q1024_rank_deficient.dut      := anp_top
top_l8_q1024_rank_deficient.params   := QAM1024=1 LAYERS_MAX=8
top_l8_q1024_rank_deficient.plusargs := +case=l8_rank_deficient +gap_pct=20 +ready_pct=70
top_l8_q1024_rank_deficient.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case l8_rank_deficient --build QAM1024=1 --build LAYERS_MAX=8

# a-priori input build
TESTS += top_prior_basic
top_prior_basic.f        := dv/top/tb_top.f
top_prior_basic.top      := tb_top
top_prior_basic.seed     := 1101
top_prior_basic.dut      := anp_top
top_prior_basic.params   := PRIOR_INPUT=1
top_prior_basic.plusargs := +case=prior_basic +gap_pct=20 +ready_pct=70 +samp_rate
top_prior_basic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_basic --build PRIOR_INPUT=1

TESTS += top_prior_random_mi05
top_prior_random_mi05.f        := dv/top/tb_top.f
top_prior_random_mi05.top      := tb_top
top_prior_random_mi05.seed     := 1102
top_prior_random_mi05.dut      := anp_top
top_prior_random_mi05.params   := PRIOR_INPUT=1
top_prior_random_mi05.plusargs := +case=prior_random_mi05 +gap_pct=10 +ready_pct=80
top_prior_random_mi05.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_random_mi05 --build PRIOR_INPUT=1

TESTS += top_prior_random_mi09
top_prior_random_mi09.f        := dv/top/tb_top.f
top_prior_random_mi09.top      := tb_top
top_prior_random_mi09.seed     := 1103
top_prior_random_mi09.dut      := anp_top
top_prior_random_mi09.params   := PRIOR_INPUT=1
top_prior_random_mi09.plusargs := +case=prior_random_mi09 +gap_pct=20 +prior_gap_pct=30 +ready_pct=70
top_prior_random_mi09.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_random_mi09 --build PRIOR_INPUT=1

TESTS += top_prior_zero
top_prior_zero.f        := dv/top/tb_top.f
top_prior_zero.top      := tb_top
top_prior_zero.seed     := 1104
top_prior_zero.dut      := anp_top
top_prior_zero.params   := PRIOR_INPUT=1
top_prior_zero.plusargs := +case=prior_zero +gap_pct=0 +ready_pct=100
top_prior_zero.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_zero --build PRIOR_INPUT=1

# zero priors against the expected beats of the same job without priors
TESTS += top_prior_zero_equal
top_prior_zero_equal.f        := dv/top/tb_top.f
top_prior_zero_equal.top      := tb_top
top_prior_zero_equal.seed     := 1152
top_prior_zero_equal.dut      := anp_top
top_prior_zero_equal.params   := PRIOR_INPUT=1
top_prior_zero_equal.plusargs := +case=prior_zero_equal +gap_pct=10 +ready_pct=90
top_prior_zero_equal.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_zero_equal --build PRIOR_INPUT=1

TESTS += top_prior_converged
top_prior_converged.f        := dv/top/tb_top.f
top_prior_converged.top      := tb_top
top_prior_converged.seed     := 1105
top_prior_converged.dut      := anp_top
top_prior_converged.params   := PRIOR_INPUT=1
top_prior_converged.plusargs := +case=prior_converged +gap_pct=10 +ready_pct=90
top_prior_converged.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_converged --build PRIOR_INPUT=1

TESTS += top_prior_converged_4x4
top_prior_converged_4x4.f        := dv/top/tb_top.f
top_prior_converged_4x4.top      := tb_top
top_prior_converged_4x4.seed     := 1153
top_prior_converged_4x4.dut      := anp_top
top_prior_converged_4x4.params   := PRIOR_INPUT=1
top_prior_converged_4x4.plusargs := +case=prior_converged_4x4 +gap_pct=20 +ready_pct=70
top_prior_converged_4x4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_converged_4x4 --build PRIOR_INPUT=1

TESTS += top_prior_opposite
top_prior_opposite.f        := dv/top/tb_top.f
top_prior_opposite.top      := tb_top
top_prior_opposite.seed     := 1106
top_prior_opposite.dut      := anp_top
top_prior_opposite.params   := PRIOR_INPUT=1
top_prior_opposite.plusargs := +case=prior_opposite +gap_pct=20 +ready_pct=70
top_prior_opposite.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_opposite --build PRIOR_INPUT=1

TESTS += top_prior_zero_channel
top_prior_zero_channel.f        := dv/top/tb_top.f
top_prior_zero_channel.top      := tb_top
top_prior_zero_channel.seed     := 1107
top_prior_zero_channel.dut      := anp_top
top_prior_zero_channel.params   := PRIOR_INPUT=1
top_prior_zero_channel.plusargs := +case=prior_zero_channel +gap_pct=10 +ready_pct=90 +idle_zero
top_prior_zero_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_zero_channel --build PRIOR_INPUT=1

TESTS += top_prior_noise_free
top_prior_noise_free.f        := dv/top/tb_top.f
top_prior_noise_free.top      := tb_top
top_prior_noise_free.seed     := 1108
top_prior_noise_free.dut      := anp_top
top_prior_noise_free.params   := PRIOR_INPUT=1
top_prior_noise_free.plusargs := +case=prior_noise_free +gap_pct=10 +ready_pct=90
top_prior_noise_free.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_noise_free --build PRIOR_INPUT=1

TESTS += top_prior_narrow
top_prior_narrow.f        := dv/top/tb_top.f
top_prior_narrow.top      := tb_top
top_prior_narrow.seed     := 1109
top_prior_narrow.dut      := anp_top
top_prior_narrow.params   := PRIOR_INPUT=1
top_prior_narrow.plusargs := +case=prior_narrow +gap_pct=20 +ready_pct=70
top_prior_narrow.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_narrow --build PRIOR_INPUT=1

TESTS += top_prior_mixed
top_prior_mixed.f        := dv/top/tb_top.f
top_prior_mixed.top      := tb_top
top_prior_mixed.seed     := 1110
top_prior_mixed.dut      := anp_top
top_prior_mixed.params   := PRIOR_INPUT=1
top_prior_mixed.plusargs := +case=prior_mixed +gap_pct=10 +ready_pct=90
top_prior_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_mixed --build PRIOR_INPUT=1

TESTS += top_prior_k1
top_prior_k1.f        := dv/top/tb_top.f
top_prior_k1.top      := tb_top
top_prior_k1.seed     := 1111
top_prior_k1.dut      := anp_top
top_prior_k1.params   := PRIOR_INPUT=1
top_prior_k1.plusargs := +case=prior_k1 +gap_pct=30 +prior_gap_pct=10 +ready_pct=60
top_prior_k1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_k1 --build PRIOR_INPUT=1

TESTS += top_prior_alternate
top_prior_alternate.f        := dv/top/tb_top.f
top_prior_alternate.top      := tb_top
top_prior_alternate.seed     := 1112
top_prior_alternate.dut      := anp_top
top_prior_alternate.params   := PRIOR_INPUT=1
top_prior_alternate.plusargs := +case=prior_alternate +gap_pct=0 +ready_pct=25 +change_min=8
top_prior_alternate.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_alternate --build PRIOR_INPUT=1

# either stream slower than the other, and both with gaps
TESTS += top_prior_slow_prior
top_prior_slow_prior.f        := dv/top/tb_top.f
top_prior_slow_prior.top      := tb_top
top_prior_slow_prior.seed     := 1113
top_prior_slow_prior.dut      := anp_top
top_prior_slow_prior.params   := PRIOR_INPUT=1
top_prior_slow_prior.plusargs := +case=prior_rates +gap_pct=0 +prior_period=6 +ready_pct=100
top_prior_slow_prior.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rates --build PRIOR_INPUT=1

TESTS += top_prior_slow_samp
top_prior_slow_samp.f        := dv/top/tb_top.f
top_prior_slow_samp.top      := tb_top
top_prior_slow_samp.seed     := 1114
top_prior_slow_samp.dut      := anp_top
top_prior_slow_samp.params   := PRIOR_INPUT=1
top_prior_slow_samp.plusargs := +case=prior_rates +gap_pct=0 +samp_period=6 +prior_period=1 +ready_pct=100
top_prior_slow_samp.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rates --build PRIOR_INPUT=1

TESTS += top_prior_gaps
top_prior_gaps.f        := dv/top/tb_top.f
top_prior_gaps.top      := tb_top
top_prior_gaps.seed     := 1115
top_prior_gaps.dut      := anp_top
top_prior_gaps.ci       := no
top_prior_gaps.params   := PRIOR_INPUT=1
top_prior_gaps.plusargs := +case=prior_rates +gap_pct=10 +prior_gap_pct=70 +ready_pct=60
top_prior_gaps.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rates --build PRIOR_INPUT=1

# prior framing, reset in mid-job on s_prior and a commit just ahead of a job start
TESTS += top_prior_frame_tlast_early
top_prior_frame_tlast_early.f        := dv/top/tb_top.f
top_prior_frame_tlast_early.top      := tb_top
top_prior_frame_tlast_early.seed     := 1116
top_prior_frame_tlast_early.dut      := anp_top
top_prior_frame_tlast_early.params   := PRIOR_INPUT=1
top_prior_frame_tlast_early.plusargs := +case=prior_frame_tlast_early +gap_pct=10 +ready_pct=90
top_prior_frame_tlast_early.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_tlast_early --build PRIOR_INPUT=1

TESTS += top_prior_frame_no_tlast
top_prior_frame_no_tlast.f        := dv/top/tb_top.f
top_prior_frame_no_tlast.top      := tb_top
top_prior_frame_no_tlast.seed     := 1117
top_prior_frame_no_tlast.dut      := anp_top
top_prior_frame_no_tlast.params   := PRIOR_INPUT=1
top_prior_frame_no_tlast.plusargs := +case=prior_frame_no_tlast +gap_pct=20 +ready_pct=70
top_prior_frame_no_tlast.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_no_tlast --build PRIOR_INPUT=1

TESTS += top_prior_frame_count
top_prior_frame_count.f        := dv/top/tb_top.f
top_prior_frame_count.top      := tb_top
top_prior_frame_count.seed     := 1154
top_prior_frame_count.dut      := anp_top
top_prior_frame_count.params   := PRIOR_INPUT=1
top_prior_frame_count.plusargs := +case=prior_frame_count +gap_pct=10 +prior_gap_pct=20 +ready_pct=80
top_prior_frame_count.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_count --build PRIOR_INPUT=1

TESTS += top_prior_frame_old_slot
top_prior_frame_old_slot.f        := dv/top/tb_top.f
top_prior_frame_old_slot.top      := tb_top
top_prior_frame_old_slot.seed     := 1118
top_prior_frame_old_slot.dut      := anp_top
top_prior_frame_old_slot.params   := PRIOR_INPUT=1
top_prior_frame_old_slot.plusargs := +case=prior_frame_old_slot +gap_pct=0 +ready_pct=100
top_prior_frame_old_slot.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_old_slot --build PRIOR_INPUT=1

TESTS += top_prior_frame_new_slot
top_prior_frame_new_slot.f        := dv/top/tb_top.f
top_prior_frame_new_slot.top      := tb_top
top_prior_frame_new_slot.seed     := 1119
top_prior_frame_new_slot.dut      := anp_top
top_prior_frame_new_slot.params   := PRIOR_INPUT=1
top_prior_frame_new_slot.plusargs := +case=prior_frame_new_slot +gap_pct=30 +prior_gap_pct=0 +ready_pct=60
top_prior_frame_new_slot.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_new_slot --build PRIOR_INPUT=1

TESTS += top_prior_frame_samp
top_prior_frame_samp.f        := dv/top/tb_top.f
top_prior_frame_samp.top      := tb_top
top_prior_frame_samp.seed     := 1120
top_prior_frame_samp.dut      := anp_top
top_prior_frame_samp.params   := PRIOR_INPUT=1
top_prior_frame_samp.plusargs := +case=prior_frame_samp +gap_pct=10 +ready_pct=90
top_prior_frame_samp.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_samp --build PRIOR_INPUT=1

TESTS += top_prior_frame_skip
top_prior_frame_skip.f        := dv/top/tb_top.f
top_prior_frame_skip.top      := tb_top
top_prior_frame_skip.seed     := 1121
top_prior_frame_skip.dut      := anp_top
top_prior_frame_skip.params   := PRIOR_INPUT=1
top_prior_frame_skip.plusargs := +case=prior_frame_skip +gap_pct=0 +ready_pct=100
top_prior_frame_skip.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_skip --build PRIOR_INPUT=1

TESTS += top_prior_reset
top_prior_reset.f        := dv/top/tb_top.f
top_prior_reset.top      := tb_top
top_prior_reset.seed     := 1122
top_prior_reset.dut      := anp_top
top_prior_reset.params   := PRIOR_INPUT=1
top_prior_reset.plusargs := +case=prior_reset +gap_pct=10 +ready_pct=80
top_prior_reset.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_reset --build PRIOR_INPUT=1

TESTS += top_prior_commit_scale
top_prior_commit_scale.f        := dv/top/tb_top.f
top_prior_commit_scale.top      := tb_top
top_prior_commit_scale.seed     := 1123
top_prior_commit_scale.dut      := anp_top
top_prior_commit_scale.params   := PRIOR_INPUT=1
top_prior_commit_scale.plusargs := +case=prior_commit_scale +gap_pct=0 +ready_pct=100
top_prior_commit_scale.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_commit_scale --build PRIOR_INPUT=1

TESTS += top_prior_commit
top_prior_commit.f        := dv/top/tb_top.f
top_prior_commit.top      := tb_top
top_prior_commit.seed     := 1124
top_prior_commit.dut      := anp_top
top_prior_commit.params   := PRIOR_INPUT=1
top_prior_commit.plusargs := +case=prior_commit +gap_pct=10 +ready_pct=90 +idle_zero
top_prior_commit.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_commit --build PRIOR_INPUT=1

# registers in traffic, release 1.0 registers, and jobs without priors that give the files of the default build
TESTS += top_prior_apb_traffic
top_prior_apb_traffic.f        := dv/top/tb_top.f
top_prior_apb_traffic.top      := tb_top
top_prior_apb_traffic.seed     := 1125
top_prior_apb_traffic.dut      := anp_top
top_prior_apb_traffic.params   := PRIOR_INPUT=1
top_prior_apb_traffic.plusargs := +case=prior_apb_traffic +gap_pct=20 +ready_pct=60 +reg_check +bg_pct=50 +bg_error_pct=10 +bg_pop
top_prior_apb_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_apb_traffic --build PRIOR_INPUT=1

TESTS += top_prior_apb_read_traffic
top_prior_apb_read_traffic.f        := dv/top/tb_top.f
top_prior_apb_read_traffic.top      := tb_top
top_prior_apb_read_traffic.seed     := 1126
top_prior_apb_read_traffic.dut      := anp_top
top_prior_apb_read_traffic.params   := PRIOR_INPUT=1
top_prior_apb_read_traffic.plusargs := +case=apb_read_traffic +gap_pct=30 +ready_pct=50 +reg_check +bg_pct=60 +bg_error_pct=10 +bg_pop
top_prior_apb_read_traffic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case apb_read_traffic --build PRIOR_INPUT=1

TESTS += top_prior_release_regs
top_prior_release_regs.f        := dv/top/tb_top.f
top_prior_release_regs.top      := tb_top
top_prior_release_regs.seed     := 1127
top_prior_release_regs.dut      := anp_top
top_prior_release_regs.params   := PRIOR_INPUT=1
top_prior_release_regs.plusargs := +case=release_regs +gap_pct=20 +ready_pct=70 +idle_zero
top_prior_release_regs.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case release_regs --build PRIOR_INPUT=1

TESTS += top_prior_mixed_k32_same
top_prior_mixed_k32_same.f        := dv/top/tb_top.f
top_prior_mixed_k32_same.top      := tb_top
top_prior_mixed_k32_same.seed     := 1128
top_prior_mixed_k32_same.dut      := anp_top
top_prior_mixed_k32_same.params   := PRIOR_INPUT=1
top_prior_mixed_k32_same.plusargs := +case=mixed_k32 +gap_pct=20 +ready_pct=70
top_prior_mixed_k32_same.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case mixed_k32 --build PRIOR_INPUT=1 --same-as PRIOR_INPUT=0

TESTS += top_prior_back_to_back_same
top_prior_back_to_back_same.f        := dv/top/tb_top.f
top_prior_back_to_back_same.top      := tb_top
top_prior_back_to_back_same.seed     := 1129
top_prior_back_to_back_same.dut      := anp_top
top_prior_back_to_back_same.params   := PRIOR_INPUT=1
top_prior_back_to_back_same.plusargs := +case=back_to_back +gap_pct=20 +ready_pct=70
top_prior_back_to_back_same.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case back_to_back --build PRIOR_INPUT=1 --same-as PRIOR_INPUT=0

TESTS += top_prior_q1024_same
top_prior_q1024_same.f        := dv/top/tb_top.f
top_prior_q1024_same.top      := tb_top
top_prior_q1024_same.seed     := 1156
top_prior_q1024_same.dut      := anp_top
top_prior_q1024_same.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_same.plusargs := +case=same_jobs_q1024 +gap_pct=10 +ready_pct=80
top_prior_q1024_same.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case same_jobs_q1024 --build QAM1024=1 --build PRIOR_INPUT=1 --same-as PRIOR_INPUT=0

TESTS += top_prior_l8_same
top_prior_l8_same.f        := dv/top/tb_top.f
top_prior_l8_same.top      := tb_top
top_prior_l8_same.seed     := 1157
top_prior_l8_same.dut      := anp_top
top_prior_l8_same.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_same.plusargs := +case=same_jobs_l8 +gap_pct=20 +ready_pct=70
top_prior_l8_same.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case same_jobs_l8 --build LAYERS_MAX=8 --build PRIOR_INPUT=1 --same-as PRIOR_INPUT=0

# issue rate and latency of prior jobs
TESTS += top_prior_throughput
top_prior_throughput.f        := dv/top/tb_top.f
top_prior_throughput.top      := tb_top
top_prior_throughput.seed     := 1130
top_prior_throughput.dut      := anp_top
top_prior_throughput.params   := PRIOR_INPUT=1
top_prior_throughput.plusargs := +case=prior_throughput +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4
top_prior_throughput.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_throughput --build PRIOR_INPUT=1

TESTS += top_prior_throughput_paced
top_prior_throughput_paced.f        := dv/top/tb_top.f
top_prior_throughput_paced.top      := tb_top
top_prior_throughput_paced.seed     := 1131
top_prior_throughput_paced.dut      := anp_top
top_prior_throughput_paced.params   := PRIOR_INPUT=1
top_prior_throughput_paced.plusargs := +case=prior_throughput +gap_pct=0 +samp_period=4 +prior_period=4 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_throughput_paced.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_throughput --build PRIOR_INPUT=1

TESTS += top_prior_latency_late_channel
top_prior_latency_late_channel.f        := dv/top/tb_top.f
top_prior_latency_late_channel.top      := tb_top
top_prior_latency_late_channel.seed     := 1132
top_prior_latency_late_channel.dut      := anp_top
top_prior_latency_late_channel.params   := PRIOR_INPUT=1
top_prior_latency_late_channel.plusargs := +case=prior_latency_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_prior_latency_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_latency_late_channel --build PRIOR_INPUT=1

# prior jobs at the issue rate with s_prior a set number of cycles ahead of or behind s_samp, both
# on a fixed schedule of one beat every 4 cycles, 4x8 256-QAM (phase4 in the 8-layer builds) or
# 8x8 (l8_phase) at K=16
TESTS += top_prior_phase_ahead3
top_prior_phase_ahead3.f        := dv/top/tb_top.f
top_prior_phase_ahead3.top      := tb_top
top_prior_phase_ahead3.seed     := 1171
top_prior_phase_ahead3.dut      := anp_top
top_prior_phase_ahead3.params   := PRIOR_INPUT=1
top_prior_phase_ahead3.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=3 +prior_delay=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_ahead3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_ahead2
top_prior_phase_ahead2.f        := dv/top/tb_top.f
top_prior_phase_ahead2.top      := tb_top
top_prior_phase_ahead2.seed     := 1172
top_prior_phase_ahead2.dut      := anp_top
top_prior_phase_ahead2.params   := PRIOR_INPUT=1
top_prior_phase_ahead2.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=2 +prior_delay=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_ahead2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_ahead1
top_prior_phase_ahead1.f        := dv/top/tb_top.f
top_prior_phase_ahead1.top      := tb_top
top_prior_phase_ahead1.seed     := 1173
top_prior_phase_ahead1.dut      := anp_top
top_prior_phase_ahead1.params   := PRIOR_INPUT=1
top_prior_phase_ahead1.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=1 +prior_delay=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_ahead1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_even
top_prior_phase_even.f        := dv/top/tb_top.f
top_prior_phase_even.top      := tb_top
top_prior_phase_even.seed     := 1174
top_prior_phase_even.dut      := anp_top
top_prior_phase_even.params   := PRIOR_INPUT=1
top_prior_phase_even.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_even.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_behind1
top_prior_phase_behind1.f        := dv/top/tb_top.f
top_prior_phase_behind1.top      := tb_top
top_prior_phase_behind1.seed     := 1175
top_prior_phase_behind1.dut      := anp_top
top_prior_phase_behind1.params   := PRIOR_INPUT=1
top_prior_phase_behind1.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=1 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_behind1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_behind2
top_prior_phase_behind2.f        := dv/top/tb_top.f
top_prior_phase_behind2.top      := tb_top
top_prior_phase_behind2.seed     := 1176
top_prior_phase_behind2.dut      := anp_top
top_prior_phase_behind2.params   := PRIOR_INPUT=1
top_prior_phase_behind2.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=2 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_behind2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_behind3
top_prior_phase_behind3.f        := dv/top/tb_top.f
top_prior_phase_behind3.top      := tb_top
top_prior_phase_behind3.seed     := 1177
top_prior_phase_behind3.dut      := anp_top
top_prior_phase_behind3.params   := PRIOR_INPUT=1
top_prior_phase_behind3.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_behind3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build PRIOR_INPUT=1

TESTS += top_prior_phase_three_jobs_behind3
top_prior_phase_three_jobs_behind3.f        := dv/top/tb_top.f
top_prior_phase_three_jobs_behind3.top      := tb_top
top_prior_phase_three_jobs_behind3.seed     := 1178
top_prior_phase_three_jobs_behind3.dut      := anp_top
top_prior_phase_three_jobs_behind3.params   := PRIOR_INPUT=1
top_prior_phase_three_jobs_behind3.plusargs := +case=prior_phase_three_jobs +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=200 +interval_limit=4 +stall_free
top_prior_phase_three_jobs_behind3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase_three_jobs --build PRIOR_INPUT=1

TESTS += top_prior_l8_phase_ahead3
top_prior_l8_phase_ahead3.f        := dv/top/tb_top.f
top_prior_l8_phase_ahead3.top      := tb_top
top_prior_l8_phase_ahead3.seed     := 1179
top_prior_l8_phase_ahead3.dut      := anp_top
top_prior_l8_phase_ahead3.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_phase_ahead3.plusargs := +case=prior_l8_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=3 +prior_delay=0 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_phase_ahead3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_phase --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_phase_behind3
top_prior_l8_phase_behind3.f        := dv/top/tb_top.f
top_prior_l8_phase_behind3.top      := tb_top
top_prior_l8_phase_behind3.seed     := 1180
top_prior_l8_phase_behind3.dut      := anp_top
top_prior_l8_phase_behind3.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_phase_behind3.plusargs := +case=prior_l8_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_phase_behind3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_phase --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_phase4_ahead3
top_prior_l8_phase4_ahead3.f        := dv/top/tb_top.f
top_prior_l8_phase4_ahead3.top      := tb_top
top_prior_l8_phase4_ahead3.seed     := 1181
top_prior_l8_phase4_ahead3.dut      := anp_top
top_prior_l8_phase4_ahead3.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_phase4_ahead3.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=3 +prior_delay=0 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_phase4_ahead3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_phase4_behind3
top_prior_l8_phase4_behind3.f        := dv/top/tb_top.f
top_prior_l8_phase4_behind3.top      := tb_top
top_prior_l8_phase4_behind3.seed     := 1182
top_prior_l8_phase4_behind3.dut      := anp_top
top_prior_l8_phase4_behind3.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_phase4_behind3.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_phase4_behind3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_q1024_phase4_ahead3
top_prior_l8_q1024_phase4_ahead3.f        := dv/top/tb_top.f
top_prior_l8_q1024_phase4_ahead3.top      := tb_top
top_prior_l8_q1024_phase4_ahead3.seed     := 1183
top_prior_l8_q1024_phase4_ahead3.dut      := anp_top
top_prior_l8_q1024_phase4_ahead3.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_q1024_phase4_ahead3.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=3 +prior_delay=0 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_q1024_phase4_ahead3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_q1024_phase4_behind3
top_prior_l8_q1024_phase4_behind3.f        := dv/top/tb_top.f
top_prior_l8_q1024_phase4_behind3.top      := tb_top
top_prior_l8_q1024_phase4_behind3.seed     := 1184
top_prior_l8_q1024_phase4_behind3.dut      := anp_top
top_prior_l8_q1024_phase4_behind3.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_q1024_phase4_behind3.plusargs := +case=prior_phase +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_q1024_phase4_behind3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_phase --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

# the option with one lane, short LLRs and without 256-QAM
TESTS += top_prior_basic_one_lane
top_prior_basic_one_lane.f        := dv/top/tb_top.f
top_prior_basic_one_lane.top      := tb_top
top_prior_basic_one_lane.seed     := 1133
top_prior_basic_one_lane.dut      := anp_top
top_prior_basic_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_prior_basic_one_lane.plusargs := +case=prior_basic +gap_pct=20 +ready_pct=70
top_prior_basic_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_basic --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_prior_mixed_one_lane
top_prior_mixed_one_lane.f        := dv/top/tb_top.f
top_prior_mixed_one_lane.top      := tb_top
top_prior_mixed_one_lane.seed     := 1134
top_prior_mixed_one_lane.dut      := anp_top
top_prior_mixed_one_lane.ci       := no
top_prior_mixed_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_prior_mixed_one_lane.plusargs := +case=prior_mixed +gap_pct=10 +ready_pct=90
top_prior_mixed_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_mixed --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_prior_basic_llr_w4
top_prior_basic_llr_w4.f        := dv/top/tb_top.f
top_prior_basic_llr_w4.top      := tb_top
top_prior_basic_llr_w4.seed     := 1135
top_prior_basic_llr_w4.dut      := anp_top
top_prior_basic_llr_w4.params   := LLR_W=4 PRIOR_INPUT=1
top_prior_basic_llr_w4.plusargs := +case=prior_basic +gap_pct=20 +ready_pct=70
top_prior_basic_llr_w4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_basic --build LLR_W=4 --build PRIOR_INPUT=1

TESTS += top_prior_mixed_llr_w5
top_prior_mixed_llr_w5.f        := dv/top/tb_top.f
top_prior_mixed_llr_w5.top      := tb_top
top_prior_mixed_llr_w5.seed     := 1136
top_prior_mixed_llr_w5.dut      := anp_top
top_prior_mixed_llr_w5.ci       := no
top_prior_mixed_llr_w5.params   := LLR_W=5 PRIOR_INPUT=1
top_prior_mixed_llr_w5.plusargs := +case=prior_mixed +gap_pct=10 +ready_pct=90
top_prior_mixed_llr_w5.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_mixed --build LLR_W=5 --build PRIOR_INPUT=1

TESTS += top_prior_basic_no_qam256
top_prior_basic_no_qam256.f        := dv/top/tb_top.f
top_prior_basic_no_qam256.top      := tb_top
top_prior_basic_no_qam256.seed     := 1137
top_prior_basic_no_qam256.dut      := anp_top
top_prior_basic_no_qam256.params   := QAM256=0 PRIOR_INPUT=1
top_prior_basic_no_qam256.plusargs := +case=prior_basic +gap_pct=20 +ready_pct=70
top_prior_basic_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_basic --build QAM256=0 --build PRIOR_INPUT=1

TESTS += top_prior_mixed_no_qam256
top_prior_mixed_no_qam256.f        := dv/top/tb_top.f
top_prior_mixed_no_qam256.top      := tb_top
top_prior_mixed_no_qam256.seed     := 1138
top_prior_mixed_no_qam256.dut      := anp_top
top_prior_mixed_no_qam256.ci       := no
top_prior_mixed_no_qam256.params   := QAM256=0 PRIOR_INPUT=1
top_prior_mixed_no_qam256.plusargs := +case=prior_mixed +gap_pct=10 +ready_pct=90
top_prior_mixed_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_mixed --build QAM256=0 --build PRIOR_INPUT=1

# the option with 1024-QAM
TESTS += top_prior_q1024_basic
top_prior_q1024_basic.f        := dv/top/tb_top.f
top_prior_q1024_basic.top      := tb_top
top_prior_q1024_basic.seed     := 1139
top_prior_q1024_basic.dut      := anp_top
top_prior_q1024_basic.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_basic.plusargs := +case=prior_basic +gap_pct=20 +ready_pct=70
top_prior_q1024_basic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_basic --build QAM1024=1 --build PRIOR_INPUT=1

TESTS += top_prior_q1024_random_mi09
top_prior_q1024_random_mi09.f        := dv/top/tb_top.f
top_prior_q1024_random_mi09.top      := tb_top
top_prior_q1024_random_mi09.seed     := 1140
top_prior_q1024_random_mi09.dut      := anp_top
top_prior_q1024_random_mi09.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_random_mi09.plusargs := +case=prior_random_mi09 +gap_pct=10 +ready_pct=80
top_prior_q1024_random_mi09.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_random_mi09 --build QAM1024=1 --build PRIOR_INPUT=1

TESTS += top_prior_q1024_random_mi05
top_prior_q1024_random_mi05.f        := dv/top/tb_top.f
top_prior_q1024_random_mi05.top      := tb_top
top_prior_q1024_random_mi05.seed     := 1155
top_prior_q1024_random_mi05.dut      := anp_top
top_prior_q1024_random_mi05.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_random_mi05.plusargs := +case=prior_random_mi05 +gap_pct=20 +prior_gap_pct=10 +ready_pct=70
top_prior_q1024_random_mi05.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_random_mi05 --build QAM1024=1 --build PRIOR_INPUT=1

TESTS += top_prior_q1024_mixed
top_prior_q1024_mixed.f        := dv/top/tb_top.f
top_prior_q1024_mixed.top      := tb_top
top_prior_q1024_mixed.seed     := 1141
top_prior_q1024_mixed.dut      := anp_top
top_prior_q1024_mixed.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_mixed.plusargs := +case=prior_mixed +gap_pct=10 +ready_pct=90
top_prior_q1024_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_mixed --build QAM1024=1 --build PRIOR_INPUT=1

TESTS += top_prior_q1024_alternate
top_prior_q1024_alternate.f        := dv/top/tb_top.f
top_prior_q1024_alternate.top      := tb_top
top_prior_q1024_alternate.seed     := 1142
top_prior_q1024_alternate.dut      := anp_top
top_prior_q1024_alternate.ci       := no
top_prior_q1024_alternate.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_alternate.plusargs := +case=prior_alternate +gap_pct=0 +ready_pct=25 +change_min=8
top_prior_q1024_alternate.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_alternate --build QAM1024=1 --build PRIOR_INPUT=1

TESTS += top_prior_q1024_frame_new_slot
top_prior_q1024_frame_new_slot.f        := dv/top/tb_top.f
top_prior_q1024_frame_new_slot.top      := tb_top
top_prior_q1024_frame_new_slot.seed     := 1143
top_prior_q1024_frame_new_slot.dut      := anp_top
top_prior_q1024_frame_new_slot.ci       := no
top_prior_q1024_frame_new_slot.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_frame_new_slot.plusargs := +case=prior_frame_new_slot +gap_pct=30 +ready_pct=60
top_prior_q1024_frame_new_slot.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_frame_new_slot --build QAM1024=1 --build PRIOR_INPUT=1

# the option with 8 layers, alone and with 1024-QAM
TESTS += top_prior_l8_basic
top_prior_l8_basic.f        := dv/top/tb_top.f
top_prior_l8_basic.top      := tb_top
top_prior_l8_basic.seed     := 1144
top_prior_l8_basic.dut      := anp_top
top_prior_l8_basic.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_basic.plusargs := +case=prior_basic +gap_pct=20 +ready_pct=70
top_prior_l8_basic.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_basic --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_random
top_prior_l8_random.f        := dv/top/tb_top.f
top_prior_l8_random.top      := tb_top
top_prior_l8_random.seed     := 1145
top_prior_l8_random.dut      := anp_top
top_prior_l8_random.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_random.plusargs := +case=prior_l8_random +gap_pct=20 +ready_pct=70
top_prior_l8_random.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_random --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_mixed
top_prior_l8_mixed.f        := dv/top/tb_top.f
top_prior_l8_mixed.top      := tb_top
top_prior_l8_mixed.seed     := 1146
top_prior_l8_mixed.dut      := anp_top
top_prior_l8_mixed.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_mixed.plusargs := +case=prior_l8_mixed +gap_pct=10 +ready_pct=90
top_prior_l8_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_mixed --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_throughput_paced
top_prior_l8_throughput_paced.f        := dv/top/tb_top.f
top_prior_l8_throughput_paced.top      := tb_top
top_prior_l8_throughput_paced.seed     := 1147
top_prior_l8_throughput_paced.dut      := anp_top
top_prior_l8_throughput_paced.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_throughput_paced.plusargs := +case=prior_l8_throughput +gap_pct=0 +samp_period=4 +prior_period=4 +ready_pct=100 +measure +latency_limit=380 +interval_limit=4 +stall_free
top_prior_l8_throughput_paced.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_throughput --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_q1024_random
top_prior_l8_q1024_random.f        := dv/top/tb_top.f
top_prior_l8_q1024_random.top      := tb_top
top_prior_l8_q1024_random.seed     := 1148
top_prior_l8_q1024_random.dut      := anp_top
top_prior_l8_q1024_random.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_q1024_random.plusargs := +case=prior_l8_random +gap_pct=20 +ready_pct=70
top_prior_l8_q1024_random.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_random --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_l8_q1024_mixed
top_prior_l8_q1024_mixed.f        := dv/top/tb_top.f
top_prior_l8_q1024_mixed.top      := tb_top
top_prior_l8_q1024_mixed.seed     := 1149
top_prior_l8_q1024_mixed.dut      := anp_top
top_prior_l8_q1024_mixed.ci       := no
top_prior_l8_q1024_mixed.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_q1024_mixed.plusargs := +case=prior_l8_mixed +gap_pct=10 +ready_pct=90
top_prior_l8_q1024_mixed.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_mixed --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

# prior jobs closed early on s_chan, whose unwritten groups must leave as in the same jobs without priors
TESTS += top_prior_zero_entry
top_prior_zero_entry.f        := dv/top/tb_top.f
top_prior_zero_entry.top      := tb_top
top_prior_zero_entry.seed     := 1158
top_prior_zero_entry.dut      := anp_top
top_prior_zero_entry.params   := PRIOR_INPUT=1
top_prior_zero_entry.plusargs := +case=prior_zero_entry +gap_pct=20 +prior_gap_pct=10 +ready_pct=70
top_prior_zero_entry.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_zero_entry --build PRIOR_INPUT=1

TESTS += top_prior_l8_zero_entry
top_prior_l8_zero_entry.f        := dv/top/tb_top.f
top_prior_l8_zero_entry.top      := tb_top
top_prior_l8_zero_entry.seed     := 1159
top_prior_l8_zero_entry.dut      := anp_top
top_prior_l8_zero_entry.params   := LAYERS_MAX=8 PRIOR_INPUT=1
top_prior_l8_zero_entry.plusargs := +case=prior_zero_entry +gap_pct=10 +ready_pct=80
top_prior_l8_zero_entry.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_zero_entry --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_prior_q1024_zero_entry
top_prior_q1024_zero_entry.f        := dv/top/tb_top.f
top_prior_q1024_zero_entry.top      := tb_top
top_prior_q1024_zero_entry.seed     := 1160
top_prior_q1024_zero_entry.dut      := anp_top
top_prior_q1024_zero_entry.params   := QAM1024=1 PRIOR_INPUT=1
top_prior_q1024_zero_entry.plusargs := +case=prior_q1024_zero_entry +gap_pct=20 +prior_gap_pct=20 +ready_pct=70
top_prior_q1024_zero_entry.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_q1024_zero_entry --build QAM1024=1 --build PRIOR_INPUT=1

# PRIOR_EN refused in builds without the option, with s_prior_tvalid toggling at random
TESTS += top_prior_refused
top_prior_refused.f        := dv/top/tb_top.f
top_prior_refused.top      := tb_top
top_prior_refused.seed     := 1150
top_prior_refused.dut      := anp_top
top_prior_refused.plusargs := +case=prior_refused +gap_pct=10 +ready_pct=90 +idle_zero +prior_noise
top_prior_refused.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_refused

TESTS += top_prior_refused_q1024
top_prior_refused_q1024.f        := dv/top/tb_top.f
top_prior_refused_q1024.top      := tb_top
top_prior_refused_q1024.seed     := 1151
top_prior_refused_q1024.dut      := anp_top
top_prior_refused_q1024.params   := QAM1024=1
top_prior_refused_q1024.plusargs := +case=prior_refused +gap_pct=10 +ready_pct=90 +prior_noise
top_prior_refused_q1024.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_refused --build QAM1024=1

# issue rate below K=16 against max(2, ceil(K/2)/NUM_LANES), s_samp offered in every cycle
TESTS += top_rate_k2
top_rate_k2.f        := dv/top/tb_top.f
top_rate_k2.top      := tb_top
top_rate_k2.seed     := 1201
top_rate_k2.dut      := anp_top
top_rate_k2.plusargs := +case=rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k2

TESTS += top_rate_k4
top_rate_k4.f        := dv/top/tb_top.f
top_rate_k4.top      := tb_top
top_rate_k4.seed     := 1202
top_rate_k4.dut      := anp_top
top_rate_k4.plusargs := +case=rate_k4 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k4.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k4

TESTS += top_rate_k6
top_rate_k6.f        := dv/top/tb_top.f
top_rate_k6.top      := tb_top
top_rate_k6.seed     := 1203
top_rate_k6.dut      := anp_top
top_rate_k6.plusargs := +case=rate_k6 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k6.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k6

TESTS += top_rate_k8
top_rate_k8.f        := dv/top/tb_top.f
top_rate_k8.top      := tb_top
top_rate_k8.seed     := 1204
top_rate_k8.dut      := anp_top
top_rate_k8.plusargs := +case=rate_k8 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k8.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k8

TESTS += top_rate_k1_one_lane
top_rate_k1_one_lane.f        := dv/top/tb_top.f
top_rate_k1_one_lane.top      := tb_top
top_rate_k1_one_lane.seed     := 1205
top_rate_k1_one_lane.dut      := anp_top
top_rate_k1_one_lane.params   := NUM_LANES=1
top_rate_k1_one_lane.plusargs := +case=rate_k1 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k1_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k1 --build NUM_LANES=1

TESTS += top_rate_k2_one_lane
top_rate_k2_one_lane.f        := dv/top/tb_top.f
top_rate_k2_one_lane.top      := tb_top
top_rate_k2_one_lane.seed     := 1206
top_rate_k2_one_lane.dut      := anp_top
top_rate_k2_one_lane.params   := NUM_LANES=1
top_rate_k2_one_lane.plusargs := +case=rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k2_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k2 --build NUM_LANES=1

TESTS += top_rate_k4_one_lane
top_rate_k4_one_lane.f        := dv/top/tb_top.f
top_rate_k4_one_lane.top      := tb_top
top_rate_k4_one_lane.seed     := 1207
top_rate_k4_one_lane.dut      := anp_top
top_rate_k4_one_lane.params   := NUM_LANES=1
top_rate_k4_one_lane.plusargs := +case=rate_k4 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k4_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k4 --build NUM_LANES=1

TESTS += top_rate_k6_one_lane
top_rate_k6_one_lane.f        := dv/top/tb_top.f
top_rate_k6_one_lane.top      := tb_top
top_rate_k6_one_lane.seed     := 1208
top_rate_k6_one_lane.dut      := anp_top
top_rate_k6_one_lane.params   := NUM_LANES=1
top_rate_k6_one_lane.plusargs := +case=rate_k6 +gap_pct=0 +ready_pct=100 +measure +interval_limit=3
top_rate_k6_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k6 --build NUM_LANES=1

TESTS += top_rate_k8_one_lane
top_rate_k8_one_lane.f        := dv/top/tb_top.f
top_rate_k8_one_lane.top      := tb_top
top_rate_k8_one_lane.seed     := 1209
top_rate_k8_one_lane.dut      := anp_top
top_rate_k8_one_lane.params   := NUM_LANES=1
top_rate_k8_one_lane.plusargs := +case=rate_k8 +gap_pct=0 +ready_pct=100 +measure +interval_limit=4
top_rate_k8_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k8 --build NUM_LANES=1

TESTS += top_rate_k10_one_lane
top_rate_k10_one_lane.f        := dv/top/tb_top.f
top_rate_k10_one_lane.top      := tb_top
top_rate_k10_one_lane.seed     := 1213
top_rate_k10_one_lane.dut      := anp_top
top_rate_k10_one_lane.params   := NUM_LANES=1
top_rate_k10_one_lane.plusargs := +case=rate_k10 +gap_pct=0 +ready_pct=100 +measure +interval_limit=5
top_rate_k10_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k10 --build NUM_LANES=1

TESTS += top_rate_k12_one_lane
top_rate_k12_one_lane.f        := dv/top/tb_top.f
top_rate_k12_one_lane.top      := tb_top
top_rate_k12_one_lane.seed     := 1214
top_rate_k12_one_lane.dut      := anp_top
top_rate_k12_one_lane.params   := NUM_LANES=1
top_rate_k12_one_lane.plusargs := +case=rate_k12 +gap_pct=0 +ready_pct=100 +measure +interval_limit=6
top_rate_k12_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k12 --build NUM_LANES=1

TESTS += top_rate_k14_one_lane
top_rate_k14_one_lane.f        := dv/top/tb_top.f
top_rate_k14_one_lane.top      := tb_top
top_rate_k14_one_lane.seed     := 1215
top_rate_k14_one_lane.dut      := anp_top
top_rate_k14_one_lane.params   := NUM_LANES=1
top_rate_k14_one_lane.plusargs := +case=rate_k14 +gap_pct=0 +ready_pct=100 +measure +interval_limit=7
top_rate_k14_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k14 --build NUM_LANES=1

# issue rate below K=16 in the a-priori input builds, with and without priors
TESTS += top_rate_k2_prior_input
top_rate_k2_prior_input.f        := dv/top/tb_top.f
top_rate_k2_prior_input.top      := tb_top
top_rate_k2_prior_input.seed     := 1280
top_rate_k2_prior_input.dut      := anp_top
top_rate_k2_prior_input.params   := PRIOR_INPUT=1
top_rate_k2_prior_input.plusargs := +case=rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k2_prior_input.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k2 --build PRIOR_INPUT=1

TESTS += top_rate_k8_prior_input
top_rate_k8_prior_input.f        := dv/top/tb_top.f
top_rate_k8_prior_input.top      := tb_top
top_rate_k8_prior_input.seed     := 1281
top_rate_k8_prior_input.dut      := anp_top
top_rate_k8_prior_input.params   := PRIOR_INPUT=1
top_rate_k8_prior_input.plusargs := +case=rate_k8 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k8_prior_input.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k8 --build PRIOR_INPUT=1

TESTS += top_rate_k2_one_lane_prior_input
top_rate_k2_one_lane_prior_input.f        := dv/top/tb_top.f
top_rate_k2_one_lane_prior_input.top      := tb_top
top_rate_k2_one_lane_prior_input.seed     := 1282
top_rate_k2_one_lane_prior_input.dut      := anp_top
top_rate_k2_one_lane_prior_input.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_k2_one_lane_prior_input.plusargs := +case=rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k2_one_lane_prior_input.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k2 --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_rate_k4_one_lane_prior_input
top_rate_k4_one_lane_prior_input.f        := dv/top/tb_top.f
top_rate_k4_one_lane_prior_input.top      := tb_top
top_rate_k4_one_lane_prior_input.seed     := 1283
top_rate_k4_one_lane_prior_input.dut      := anp_top
top_rate_k4_one_lane_prior_input.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_k4_one_lane_prior_input.plusargs := +case=rate_k4 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k4_one_lane_prior_input.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k4 --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_rate_k2_l8_q1024_prior_input
top_rate_k2_l8_q1024_prior_input.f        := dv/top/tb_top.f
top_rate_k2_l8_q1024_prior_input.top      := tb_top
top_rate_k2_l8_q1024_prior_input.seed     := 1284
top_rate_k2_l8_q1024_prior_input.dut      := anp_top
top_rate_k2_l8_q1024_prior_input.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_rate_k2_l8_q1024_prior_input.plusargs := +case=rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_k2_l8_q1024_prior_input.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case rate_k2 --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2
top_rate_prior_k2.f        := dv/top/tb_top.f
top_rate_prior_k2.top      := tb_top
top_rate_prior_k2.seed     := 1285
top_rate_prior_k2.dut      := anp_top
top_rate_prior_k2.params   := PRIOR_INPUT=1
top_rate_prior_k2.plusargs := +case=prior_rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_prior_k2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_even
top_rate_prior_k2_even.f        := dv/top/tb_top.f
top_rate_prior_k2_even.top      := tb_top
top_rate_prior_k2_even.seed     := 1286
top_rate_prior_k2_even.dut      := anp_top
top_rate_prior_k2_even.params   := PRIOR_INPUT=1
top_rate_prior_k2_even.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=0 +prior_delay=0 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_even.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_behind1
top_rate_prior_k2_behind1.f        := dv/top/tb_top.f
top_rate_prior_k2_behind1.top      := tb_top
top_rate_prior_k2_behind1.seed     := 1287
top_rate_prior_k2_behind1.dut      := anp_top
top_rate_prior_k2_behind1.params   := PRIOR_INPUT=1
top_rate_prior_k2_behind1.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=0 +prior_delay=1 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_behind1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_behind2
top_rate_prior_k2_behind2.f        := dv/top/tb_top.f
top_rate_prior_k2_behind2.top      := tb_top
top_rate_prior_k2_behind2.seed     := 1288
top_rate_prior_k2_behind2.dut      := anp_top
top_rate_prior_k2_behind2.params   := PRIOR_INPUT=1
top_rate_prior_k2_behind2.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=0 +prior_delay=2 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_behind2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_ahead1
top_rate_prior_k2_ahead1.f        := dv/top/tb_top.f
top_rate_prior_k2_ahead1.top      := tb_top
top_rate_prior_k2_ahead1.seed     := 1289
top_rate_prior_k2_ahead1.dut      := anp_top
top_rate_prior_k2_ahead1.params   := PRIOR_INPUT=1
top_rate_prior_k2_ahead1.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=1 +prior_delay=0 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_ahead1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_one_lane
top_rate_prior_k2_one_lane.f        := dv/top/tb_top.f
top_rate_prior_k2_one_lane.top      := tb_top
top_rate_prior_k2_one_lane.seed     := 1290
top_rate_prior_k2_one_lane.dut      := anp_top
top_rate_prior_k2_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_prior_k2_one_lane.plusargs := +case=prior_rate_k2 +gap_pct=0 +ready_pct=100 +measure +interval_limit=2
top_rate_prior_k2_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_even_one_lane
top_rate_prior_k2_even_one_lane.f        := dv/top/tb_top.f
top_rate_prior_k2_even_one_lane.top      := tb_top
top_rate_prior_k2_even_one_lane.seed     := 1291
top_rate_prior_k2_even_one_lane.dut      := anp_top
top_rate_prior_k2_even_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_prior_k2_even_one_lane.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=0 +prior_delay=0 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_even_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_behind1_one_lane
top_rate_prior_k2_behind1_one_lane.f        := dv/top/tb_top.f
top_rate_prior_k2_behind1_one_lane.top      := tb_top
top_rate_prior_k2_behind1_one_lane.seed     := 1292
top_rate_prior_k2_behind1_one_lane.dut      := anp_top
top_rate_prior_k2_behind1_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_prior_k2_behind1_one_lane.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=0 +prior_delay=1 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_behind1_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_behind2_one_lane
top_rate_prior_k2_behind2_one_lane.f        := dv/top/tb_top.f
top_rate_prior_k2_behind2_one_lane.top      := tb_top
top_rate_prior_k2_behind2_one_lane.seed     := 1293
top_rate_prior_k2_behind2_one_lane.dut      := anp_top
top_rate_prior_k2_behind2_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_prior_k2_behind2_one_lane.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=0 +prior_delay=2 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_behind2_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_rate_prior_k2_ahead1_one_lane
top_rate_prior_k2_ahead1_one_lane.f        := dv/top/tb_top.f
top_rate_prior_k2_ahead1_one_lane.top      := tb_top
top_rate_prior_k2_ahead1_one_lane.seed     := 1294
top_rate_prior_k2_ahead1_one_lane.dut      := anp_top
top_rate_prior_k2_ahead1_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_rate_prior_k2_ahead1_one_lane.plusargs := +case=prior_rate_k2 +gap_pct=0 +samp_period=2 +prior_period=2 +schedule_slip +samp_delay=1 +prior_delay=0 +ready_pct=100 +measure +interval_limit=2 +stall_free
top_rate_prior_k2_ahead1_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_rate_k2 --build NUM_LANES=1 --build PRIOR_INPUT=1

# 4x8 64-QAM at K=16 on one lane, alone and with the next channel in the QR unit
TESTS += top_latency_one_lane
top_latency_one_lane.f        := dv/top/tb_top.f
top_latency_one_lane.top      := tb_top
top_latency_one_lane.seed     := 1210
top_latency_one_lane.dut      := anp_top
top_latency_one_lane.params   := NUM_LANES=1
top_latency_one_lane.plusargs := +case=latency_qam64 +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=8
top_latency_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_qam64 --build NUM_LANES=1

TESTS += top_latency_late_channel_one_lane
top_latency_late_channel_one_lane.f        := dv/top/tb_top.f
top_latency_late_channel_one_lane.top      := tb_top
top_latency_late_channel_one_lane.seed     := 1211
top_latency_late_channel_one_lane.dut      := anp_top
top_latency_late_channel_one_lane.params   := NUM_LANES=1
top_latency_late_channel_one_lane.plusargs := +case=latency_qam64_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=8
top_latency_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_qam64_late_channel --build NUM_LANES=1

TESTS += top_latency_one_lane_hard_no_qam256
top_latency_one_lane_hard_no_qam256.f        := dv/top/tb_top.f
top_latency_one_lane_hard_no_qam256.top      := tb_top
top_latency_one_lane_hard_no_qam256.seed     := 1212
top_latency_one_lane_hard_no_qam256.dut      := anp_top
top_latency_one_lane_hard_no_qam256.params   := NUM_LANES=1 SOFT_OUTPUT=0 QAM256=0
top_latency_one_lane_hard_no_qam256.plusargs := +case=latency_qam64 +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=8
top_latency_one_lane_hard_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_qam64 --build NUM_LANES=1 --build SOFT_OUTPUT=0 --build QAM256=0

# latency at K=16 behind a 1-RE prior job, and in the first vectors after a job at K=12 or K=32
TESTS += top_review_prior_one_re_job
top_review_prior_one_re_job.f        := dv/top/tb_top.f
top_review_prior_one_re_job.top      := tb_top
top_review_prior_one_re_job.seed     := 1231
top_review_prior_one_re_job.dut      := anp_top
top_review_prior_one_re_job.params   := PRIOR_INPUT=1
top_review_prior_one_re_job.plusargs := +case=prior_latency_one_re_job +gap_pct=0 +prior_period=8 +prior_delay=60 +ready_pct=100 +measure +latency_limit=200
top_review_prior_one_re_job.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_latency_one_re_job --build PRIOR_INPUT=1

TESTS += top_review_one_lane_k12_to_k16
top_review_one_lane_k12_to_k16.f        := dv/top/tb_top.f
top_review_one_lane_k12_to_k16.top      := tb_top
top_review_one_lane_k12_to_k16.seed     := 1232
top_review_one_lane_k12_to_k16.dut      := anp_top
top_review_one_lane_k12_to_k16.params   := NUM_LANES=1
top_review_one_lane_k12_to_k16.plusargs := +case=latency_k12_to_k16 +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_review_one_lane_k12_to_k16.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_k12_to_k16 --build NUM_LANES=1

TESTS += top_review_k32_to_k16
top_review_k32_to_k16.f        := dv/top/tb_top.f
top_review_k32_to_k16.top      := tb_top
top_review_k32_to_k16.seed     := 1233
top_review_k32_to_k16.dut      := anp_top
top_review_k32_to_k16.plusargs := +case=latency_k32_to_k16 +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_review_k32_to_k16.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_k32_to_k16

TESTS += top_review_prior_one_re_k32_to_k16
top_review_prior_one_re_k32_to_k16.f        := dv/top/tb_top.f
top_review_prior_one_re_k32_to_k16.top      := tb_top
top_review_prior_one_re_k32_to_k16.seed     := 1304
top_review_prior_one_re_k32_to_k16.dut      := anp_top
top_review_prior_one_re_k32_to_k16.params   := PRIOR_INPUT=1
top_review_prior_one_re_k32_to_k16.plusargs := +case=prior_one_re_k32_to_k16 +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_review_prior_one_re_k32_to_k16.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_k32_to_k16 --build PRIOR_INPUT=1

# a job whose channel is still arriving behind a 1-RE prior job, and the one-lane cases at K=16
TESTS += top_review_prior_one_re_late_channel
top_review_prior_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_one_re_late_channel.top      := tb_top
top_review_prior_one_re_late_channel.seed     := 1234
top_review_prior_one_re_late_channel.dut      := anp_top
top_review_prior_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_one_re_late_channel.plusargs := +case=prior_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_late_channel_one_lane
top_review_prior_one_re_late_channel_one_lane.f        := dv/top/tb_top.f
top_review_prior_one_re_late_channel_one_lane.top      := tb_top
top_review_prior_one_re_late_channel_one_lane.seed     := 1235
top_review_prior_one_re_late_channel_one_lane.dut      := anp_top
top_review_prior_one_re_late_channel_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_one_re_late_channel_one_lane.plusargs := +case=prior_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_one_re_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_l8_q1024_one_re_late_channel
top_review_prior_l8_q1024_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_l8_q1024_one_re_late_channel.top      := tb_top
top_review_prior_l8_q1024_one_re_late_channel.seed     := 1236
top_review_prior_l8_q1024_one_re_late_channel.dut      := anp_top
top_review_prior_l8_q1024_one_re_late_channel.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_review_prior_l8_q1024_one_re_late_channel.plusargs := +case=prior_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=380 +samp_after_chan
top_review_prior_l8_q1024_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_review_prior_l8_q1024_one_re_random
top_review_prior_l8_q1024_one_re_random.f        := dv/top/tb_top.f
top_review_prior_l8_q1024_one_re_random.top      := tb_top
top_review_prior_l8_q1024_one_re_random.seed     := 1237
top_review_prior_l8_q1024_one_re_random.dut      := anp_top
top_review_prior_l8_q1024_one_re_random.params   := QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
top_review_prior_l8_q1024_one_re_random.plusargs := +case=prior_l8_one_re_random +gap_pct=0 +ready_pct=100 +measure +latency_limit=380 +samp_after_chan
top_review_prior_l8_q1024_one_re_random.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_l8_one_re_random --build QAM1024=1 --build LAYERS_MAX=8 --build PRIOR_INPUT=1

TESTS += top_review_one_lane_k12_to_k16_hard_no_qam256
top_review_one_lane_k12_to_k16_hard_no_qam256.f        := dv/top/tb_top.f
top_review_one_lane_k12_to_k16_hard_no_qam256.top      := tb_top
top_review_one_lane_k12_to_k16_hard_no_qam256.seed     := 1238
top_review_one_lane_k12_to_k16_hard_no_qam256.dut      := anp_top
top_review_one_lane_k12_to_k16_hard_no_qam256.params   := NUM_LANES=1 SOFT_OUTPUT=0 QAM256=0
top_review_one_lane_k12_to_k16_hard_no_qam256.plusargs := +case=latency_k12_to_k16 +gap_pct=0 +ready_pct=100 +measure +latency_limit=200
top_review_one_lane_k12_to_k16_hard_no_qam256.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case latency_k12_to_k16 --build NUM_LANES=1 --build SOFT_OUTPUT=0 --build QAM256=0

TESTS += top_review_prior_one_lane_long_job
top_review_prior_one_lane_long_job.f        := dv/top/tb_top.f
top_review_prior_one_lane_long_job.top      := tb_top
top_review_prior_one_lane_long_job.seed     := 1239
top_review_prior_one_lane_long_job.dut      := anp_top
top_review_prior_one_lane_long_job.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_one_lane_long_job.plusargs := +case=prior_long_job +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=8
top_review_prior_one_lane_long_job.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_long_job --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_one_lane_long_job_without_priors
top_review_prior_one_lane_long_job_without_priors.f        := dv/top/tb_top.f
top_review_prior_one_lane_long_job_without_priors.top      := tb_top
top_review_prior_one_lane_long_job_without_priors.seed     := 1240
top_review_prior_one_lane_long_job_without_priors.dut      := anp_top
top_review_prior_one_lane_long_job_without_priors.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_one_lane_long_job_without_priors.plusargs := +case=prior_long_job_without_priors +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +interval_limit=8
top_review_prior_one_lane_long_job_without_priors.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_long_job_without_priors --build NUM_LANES=1 --build PRIOR_INPUT=1

# samples of a job whose channel is still arriving, behind short, framed and cut prior jobs
TESTS += top_review_prior_two_one_re_late_channel
top_review_prior_two_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_two_one_re_late_channel.top      := tb_top
top_review_prior_two_one_re_late_channel.seed     := 1250
top_review_prior_two_one_re_late_channel.dut      := anp_top
top_review_prior_two_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_two_one_re_late_channel.plusargs := +case=prior_two_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_two_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_two_one_re_late_channel_one_lane
top_review_prior_two_one_re_late_channel_one_lane.f        := dv/top/tb_top.f
top_review_prior_two_one_re_late_channel_one_lane.top      := tb_top
top_review_prior_two_one_re_late_channel_one_lane.seed     := 1251
top_review_prior_two_one_re_late_channel_one_lane.dut      := anp_top
top_review_prior_two_one_re_late_channel_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_two_one_re_late_channel_one_lane.plusargs := +case=prior_two_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_two_one_re_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_one_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_five_one_re_late_channel_behind1
top_review_prior_five_one_re_late_channel_behind1.f        := dv/top/tb_top.f
top_review_prior_five_one_re_late_channel_behind1.top      := tb_top
top_review_prior_five_one_re_late_channel_behind1.seed     := 1252
top_review_prior_five_one_re_late_channel_behind1.dut      := anp_top
top_review_prior_five_one_re_late_channel_behind1.params   := PRIOR_INPUT=1
top_review_prior_five_one_re_late_channel_behind1.plusargs := +case=prior_five_one_re_late_channel +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=1 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_five_one_re_late_channel_behind1.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_five_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_five_one_re_late_channel_behind2
top_review_prior_five_one_re_late_channel_behind2.f        := dv/top/tb_top.f
top_review_prior_five_one_re_late_channel_behind2.top      := tb_top
top_review_prior_five_one_re_late_channel_behind2.seed     := 1253
top_review_prior_five_one_re_late_channel_behind2.dut      := anp_top
top_review_prior_five_one_re_late_channel_behind2.params   := PRIOR_INPUT=1
top_review_prior_five_one_re_late_channel_behind2.plusargs := +case=prior_five_one_re_late_channel +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=2 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_five_one_re_late_channel_behind2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_five_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_five_one_re_late_channel_behind3
top_review_prior_five_one_re_late_channel_behind3.f        := dv/top/tb_top.f
top_review_prior_five_one_re_late_channel_behind3.top      := tb_top
top_review_prior_five_one_re_late_channel_behind3.seed     := 1254
top_review_prior_five_one_re_late_channel_behind3.dut      := anp_top
top_review_prior_five_one_re_late_channel_behind3.params   := PRIOR_INPUT=1
top_review_prior_five_one_re_late_channel_behind3.plusargs := +case=prior_five_one_re_late_channel +gap_pct=0 +samp_period=4 +prior_period=4 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_five_one_re_late_channel_behind3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_five_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_five_one_re_late_channel_behind3_one_lane
top_review_prior_five_one_re_late_channel_behind3_one_lane.f        := dv/top/tb_top.f
top_review_prior_five_one_re_late_channel_behind3_one_lane.top      := tb_top
top_review_prior_five_one_re_late_channel_behind3_one_lane.seed     := 1255
top_review_prior_five_one_re_late_channel_behind3_one_lane.dut      := anp_top
top_review_prior_five_one_re_late_channel_behind3_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_five_one_re_late_channel_behind3_one_lane.plusargs := +case=prior_five_one_re_late_channel +gap_pct=0 +samp_period=8 +prior_period=8 +samp_delay=0 +prior_delay=3 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_five_one_re_late_channel_behind3_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_five_one_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_late_channel_samp_every2
top_review_prior_one_re_late_channel_samp_every2.f        := dv/top/tb_top.f
top_review_prior_one_re_late_channel_samp_every2.top      := tb_top
top_review_prior_one_re_late_channel_samp_every2.seed     := 1256
top_review_prior_one_re_late_channel_samp_every2.dut      := anp_top
top_review_prior_one_re_late_channel_samp_every2.params   := PRIOR_INPUT=1
top_review_prior_one_re_late_channel_samp_every2.plusargs := +case=prior_one_re_late_channel +gap_pct=0 +samp_period=2 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_one_re_late_channel_samp_every2.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_late_channel_samp_every3
top_review_prior_one_re_late_channel_samp_every3.f        := dv/top/tb_top.f
top_review_prior_one_re_late_channel_samp_every3.top      := tb_top
top_review_prior_one_re_late_channel_samp_every3.seed     := 1257
top_review_prior_one_re_late_channel_samp_every3.dut      := anp_top
top_review_prior_one_re_late_channel_samp_every3.params   := PRIOR_INPUT=1
top_review_prior_one_re_late_channel_samp_every3.plusargs := +case=prior_one_re_late_channel +gap_pct=0 +samp_period=3 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_one_re_late_channel_samp_every3.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_late_channel_samp_every3_one_lane
top_review_prior_one_re_late_channel_samp_every3_one_lane.f        := dv/top/tb_top.f
top_review_prior_one_re_late_channel_samp_every3_one_lane.top      := tb_top
top_review_prior_one_re_late_channel_samp_every3_one_lane.seed     := 1258
top_review_prior_one_re_late_channel_samp_every3_one_lane.dut      := anp_top
top_review_prior_one_re_late_channel_samp_every3_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_one_re_late_channel_samp_every3_one_lane.plusargs := +case=prior_one_re_late_channel +gap_pct=0 +samp_period=3 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_one_re_late_channel_samp_every3_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_two_re_late_channel
top_review_prior_two_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_two_re_late_channel.top      := tb_top
top_review_prior_two_re_late_channel.seed     := 1259
top_review_prior_two_re_late_channel.dut      := anp_top
top_review_prior_two_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_two_re_late_channel.plusargs := +case=prior_two_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_two_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_two_re_late_channel_one_lane
top_review_prior_two_re_late_channel_one_lane.f        := dv/top/tb_top.f
top_review_prior_two_re_late_channel_one_lane.top      := tb_top
top_review_prior_two_re_late_channel_one_lane.seed     := 1260
top_review_prior_two_re_late_channel_one_lane.dut      := anp_top
top_review_prior_two_re_late_channel_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_two_re_late_channel_one_lane.plusargs := +case=prior_two_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_two_re_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_three_re_late_channel
top_review_prior_three_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_three_re_late_channel.top      := tb_top
top_review_prior_three_re_late_channel.seed     := 1261
top_review_prior_three_re_late_channel.dut      := anp_top
top_review_prior_three_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_three_re_late_channel.plusargs := +case=prior_three_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_three_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_three_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_three_re_late_channel_one_lane
top_review_prior_three_re_late_channel_one_lane.f        := dv/top/tb_top.f
top_review_prior_three_re_late_channel_one_lane.top      := tb_top
top_review_prior_three_re_late_channel_one_lane.seed     := 1262
top_review_prior_three_re_late_channel_one_lane.dut      := anp_top
top_review_prior_three_re_late_channel_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_three_re_late_channel_one_lane.plusargs := +case=prior_three_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_three_re_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_three_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_two_three_re_late_channel
top_review_prior_two_three_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_two_three_re_late_channel.top      := tb_top
top_review_prior_two_three_re_late_channel.seed     := 1263
top_review_prior_two_three_re_late_channel.dut      := anp_top
top_review_prior_two_three_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_two_three_re_late_channel.plusargs := +case=prior_two_three_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_two_three_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_three_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_without_priors_late_channel
top_review_prior_one_re_without_priors_late_channel.f        := dv/top/tb_top.f
top_review_prior_one_re_without_priors_late_channel.top      := tb_top
top_review_prior_one_re_without_priors_late_channel.seed     := 1264
top_review_prior_one_re_without_priors_late_channel.dut      := anp_top
top_review_prior_one_re_without_priors_late_channel.params   := PRIOR_INPUT=1
top_review_prior_one_re_without_priors_late_channel.plusargs := +case=prior_one_re_without_priors_late_channel +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_one_re_without_priors_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_without_priors_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_without_priors_late_channel_one_lane
top_review_prior_one_re_without_priors_late_channel_one_lane.f        := dv/top/tb_top.f
top_review_prior_one_re_without_priors_late_channel_one_lane.top      := tb_top
top_review_prior_one_re_without_priors_late_channel_one_lane.seed     := 1265
top_review_prior_one_re_without_priors_late_channel_one_lane.dut      := anp_top
top_review_prior_one_re_without_priors_late_channel_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_one_re_without_priors_late_channel_one_lane.plusargs := +case=prior_one_re_without_priors_late_channel +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_one_re_without_priors_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_without_priors_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_late_channel_without_priors
top_review_prior_one_re_late_channel_without_priors.f        := dv/top/tb_top.f
top_review_prior_one_re_late_channel_without_priors.top      := tb_top
top_review_prior_one_re_late_channel_without_priors.seed     := 1266
top_review_prior_one_re_late_channel_without_priors.dut      := anp_top
top_review_prior_one_re_late_channel_without_priors.params   := PRIOR_INPUT=1
top_review_prior_one_re_late_channel_without_priors.plusargs := +case=prior_one_re_late_channel_without_priors +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_one_re_late_channel_without_priors.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_late_channel_without_priors --build PRIOR_INPUT=1

TESTS += top_review_prior_late_one_re_late_channel
top_review_prior_late_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_late_one_re_late_channel.top      := tb_top
top_review_prior_late_one_re_late_channel.seed     := 1267
top_review_prior_late_one_re_late_channel.dut      := anp_top
top_review_prior_late_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_late_one_re_late_channel.plusargs := +case=prior_late_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_late_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_late_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_one_re_no_tlast_late_channel
top_review_prior_one_re_no_tlast_late_channel.f        := dv/top/tb_top.f
top_review_prior_one_re_no_tlast_late_channel.top      := tb_top
top_review_prior_one_re_no_tlast_late_channel.seed     := 1268
top_review_prior_one_re_no_tlast_late_channel.dut      := anp_top
top_review_prior_one_re_no_tlast_late_channel.params   := PRIOR_INPUT=1
top_review_prior_one_re_no_tlast_late_channel.plusargs := +case=prior_one_re_no_tlast_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_one_re_no_tlast_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_one_re_no_tlast_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_stale_sample_late_channel
top_review_prior_stale_sample_late_channel.f        := dv/top/tb_top.f
top_review_prior_stale_sample_late_channel.top      := tb_top
top_review_prior_stale_sample_late_channel.seed     := 1269
top_review_prior_stale_sample_late_channel.dut      := anp_top
top_review_prior_stale_sample_late_channel.params   := PRIOR_INPUT=1
top_review_prior_stale_sample_late_channel.plusargs := +case=prior_stale_sample_late_channel +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_stale_sample_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_stale_sample_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_tlast_early_late_channel
top_review_prior_tlast_early_late_channel.f        := dv/top/tb_top.f
top_review_prior_tlast_early_late_channel.top      := tb_top
top_review_prior_tlast_early_late_channel.seed     := 1270
top_review_prior_tlast_early_late_channel.dut      := anp_top
top_review_prior_tlast_early_late_channel.params   := PRIOR_INPUT=1
top_review_prior_tlast_early_late_channel.plusargs := +case=prior_tlast_early_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_tlast_early_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_tlast_early_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_tlast_early_one_re_late_channel
top_review_prior_tlast_early_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_tlast_early_one_re_late_channel.top      := tb_top
top_review_prior_tlast_early_one_re_late_channel.seed     := 1271
top_review_prior_tlast_early_one_re_late_channel.dut      := anp_top
top_review_prior_tlast_early_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_tlast_early_one_re_late_channel.plusargs := +case=prior_tlast_early_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_tlast_early_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_tlast_early_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_slot_change_late_channel
top_review_prior_slot_change_late_channel.f        := dv/top/tb_top.f
top_review_prior_slot_change_late_channel.top      := tb_top
top_review_prior_slot_change_late_channel.seed     := 1272
top_review_prior_slot_change_late_channel.dut      := anp_top
top_review_prior_slot_change_late_channel.params   := PRIOR_INPUT=1
top_review_prior_slot_change_late_channel.plusargs := +case=prior_slot_change_late_channel +gap_pct=0 +ready_pct=100 +measure
top_review_prior_slot_change_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_slot_change_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_slot_change_one_re_late_channel
top_review_prior_slot_change_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_slot_change_one_re_late_channel.top      := tb_top
top_review_prior_slot_change_one_re_late_channel.seed     := 1273
top_review_prior_slot_change_one_re_late_channel.dut      := anp_top
top_review_prior_slot_change_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_slot_change_one_re_late_channel.plusargs := +case=prior_slot_change_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_slot_change_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_slot_change_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_slot_change_one_re_late_channel_one_lane
top_review_prior_slot_change_one_re_late_channel_one_lane.f        := dv/top/tb_top.f
top_review_prior_slot_change_one_re_late_channel_one_lane.top      := tb_top
top_review_prior_slot_change_one_re_late_channel_one_lane.seed     := 1274
top_review_prior_slot_change_one_re_late_channel_one_lane.dut      := anp_top
top_review_prior_slot_change_one_re_late_channel_one_lane.params   := NUM_LANES=1 PRIOR_INPUT=1
top_review_prior_slot_change_one_re_late_channel_one_lane.plusargs := +case=prior_slot_change_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_slot_change_one_re_late_channel_one_lane.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_slot_change_one_re_late_channel --build NUM_LANES=1 --build PRIOR_INPUT=1

TESTS += top_review_prior_two_re_tlast_early_one_re_late_channel
top_review_prior_two_re_tlast_early_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_two_re_tlast_early_one_re_late_channel.top      := tb_top
top_review_prior_two_re_tlast_early_one_re_late_channel.seed     := 1275
top_review_prior_two_re_tlast_early_one_re_late_channel.dut      := anp_top
top_review_prior_two_re_tlast_early_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_two_re_tlast_early_one_re_late_channel.plusargs := +case=prior_two_re_tlast_early_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +latency_limit=200 +samp_after_chan
top_review_prior_two_re_tlast_early_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_re_tlast_early_one_re_late_channel --build PRIOR_INPUT=1

TESTS += top_review_prior_two_re_slot_change_one_re_late_channel
top_review_prior_two_re_slot_change_one_re_late_channel.f        := dv/top/tb_top.f
top_review_prior_two_re_slot_change_one_re_late_channel.top      := tb_top
top_review_prior_two_re_slot_change_one_re_late_channel.seed     := 1276
top_review_prior_two_re_slot_change_one_re_late_channel.dut      := anp_top
top_review_prior_two_re_slot_change_one_re_late_channel.params   := PRIOR_INPUT=1
top_review_prior_two_re_slot_change_one_re_late_channel.plusargs := +case=prior_two_re_slot_change_one_re_late_channel +gap_pct=0 +ready_pct=100 +measure +samp_after_chan
top_review_prior_two_re_slot_change_one_re_late_channel.gen       = python3 dv/top/gen_case.py $(TEST_DIR) --case prior_two_re_slot_change_one_re_late_channel --build PRIOR_INPUT=1
