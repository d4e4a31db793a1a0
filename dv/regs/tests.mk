# register file and job control
REGS_SMALL := NUM_LANES=1 SOFT_OUTPUT=0 QAM256=0 KMAX=8 LLR_W=5 GROUPS_PER_BANK=256
REGS_LLR6 := KMAX=16 LLR_W=6 GROUPS_PER_BANK=512
REGS_QAM1024 := QAM1024=1

TESTS += regs_commit
regs_commit.f        := dv/regs/tb_regs.f
regs_commit.top      := tb_regs
regs_commit.seed     := 101
regs_commit.plusargs := +test=regs_commit

TESTS += regs_commit_small
regs_commit_small.f        := dv/regs/tb_regs.f
regs_commit_small.top      := tb_regs
regs_commit_small.seed     := 102
regs_commit_small.params   := $(REGS_SMALL)
regs_commit_small.plusargs := +test=regs_commit

TESTS += regs_commit_llr6
regs_commit_llr6.f        := dv/regs/tb_regs.f
regs_commit_llr6.top      := tb_regs
regs_commit_llr6.seed     := 103
regs_commit_llr6.params   := $(REGS_LLR6)
regs_commit_llr6.plusargs := +test=regs_commit

TESTS += regs_shadow
regs_shadow.f        := dv/regs/tb_regs.f
regs_shadow.top      := tb_regs
regs_shadow.seed     := 111
regs_shadow.plusargs := +test=regs_shadow

TESTS += regs_commit_meet
regs_commit_meet.f        := dv/regs/tb_regs.f
regs_commit_meet.top      := tb_regs
regs_commit_meet.seed     := 121
regs_commit_meet.plusargs := +test=regs_commit_meet

TESTS += regs_enable
regs_enable.f        := dv/regs/tb_regs.f
regs_enable.top      := tb_regs
regs_enable.seed     := 131
regs_enable.plusargs := +test=regs_enable

TESTS += regs_reuse
regs_reuse.f        := dv/regs/tb_regs.f
regs_reuse.top      := tb_regs
regs_reuse.seed     := 141
regs_reuse.plusargs := +test=regs_reuse

TESTS += regs_irq
regs_irq.f        := dv/regs/tb_regs.f
regs_irq.top      := tb_regs
regs_irq.seed     := 151
regs_irq.plusargs := +test=regs_irq

TESTS += regs_stats
regs_stats.f        := dv/regs/tb_regs.f
regs_stats.top      := tb_regs
regs_stats.seed     := 161
regs_stats.plusargs := +test=regs_stats

TESTS += regs_apb
regs_apb.f        := dv/regs/tb_regs.f
regs_apb.top      := tb_regs
regs_apb.seed     := 171
regs_apb.plusargs := +test=regs_apb

TESTS += regs_apb_small
regs_apb_small.f        := dv/regs/tb_regs.f
regs_apb_small.top      := tb_regs
regs_apb_small.seed     := 172
regs_apb_small.params   := $(REGS_SMALL)
regs_apb_small.plusargs := +test=regs_apb

TESTS += regs_apb_groups64k
regs_apb_groups64k.f        := dv/regs/tb_regs.f
regs_apb_groups64k.top      := tb_regs
regs_apb_groups64k.seed     := 173
regs_apb_groups64k.params   := GROUPS_PER_BANK=65536 KMAX=2
regs_apb_groups64k.plusargs := +test=regs_apb

TESTS += regs_reset
regs_reset.f        := dv/regs/tb_regs.f
regs_reset.top      := tb_regs
regs_reset.seed     := 181
regs_reset.plusargs := +test=regs_reset
regs_reset.dut      := tb_regs.u_dut

TESTS += regs_random
regs_random.f        := dv/regs/tb_regs.f
regs_random.top      := tb_regs
regs_random.seed     := 191
regs_random.plusargs := +test=regs_random

TESTS += regs_random_init
regs_random_init.f        := dv/regs/tb_regs.f
regs_random_init.top      := tb_regs
regs_random_init.seed     := 192
regs_random_init.plusargs := +test=regs_random +cycles=20000
regs_random_init.dut      := tb_regs.u_dut

TESTS += regs_random_small
regs_random_small.f        := dv/regs/tb_regs.f
regs_random_small.top      := tb_regs
regs_random_small.seed     := 193
regs_random_small.params   := $(REGS_SMALL)
regs_random_small.plusargs := +test=regs_random

TESTS += regs_random_llr6
regs_random_llr6.f        := dv/regs/tb_regs.f
regs_random_llr6.top      := tb_regs
regs_random_llr6.seed     := 194
regs_random_llr6.params   := $(REGS_LLR6)
regs_random_llr6.plusargs := +test=regs_random

TESTS += regs_q1024
regs_q1024.f        := dv/regs/tb_regs.f
regs_q1024.top      := tb_regs
regs_q1024.seed     := 201
regs_q1024.plusargs := +test=regs_q1024

TESTS += regs_q1024_small
regs_q1024_small.f        := dv/regs/tb_regs.f
regs_q1024_small.top      := tb_regs
regs_q1024_small.seed     := 202
regs_q1024_small.params   := $(REGS_SMALL)
regs_q1024_small.plusargs := +test=regs_q1024

TESTS += regs_release
regs_release.f        := dv/regs/tb_regs.f
regs_release.top      := tb_regs
regs_release.seed     := 211
regs_release.plusargs := +test=regs_release

TESTS += regs_release_small
regs_release_small.f        := dv/regs/tb_regs.f
regs_release_small.top      := tb_regs
regs_release_small.seed     := 212
regs_release_small.params   := $(REGS_SMALL)
regs_release_small.plusargs := +test=regs_release


# 1024-QAM build

TESTS += regs_commit_qam1024
regs_commit_qam1024.f        := dv/regs/tb_regs.f
regs_commit_qam1024.top      := tb_regs
regs_commit_qam1024.seed     := 301
regs_commit_qam1024.params   := $(REGS_QAM1024)
regs_commit_qam1024.plusargs := +test=regs_commit

TESTS += regs_shadow_qam1024
regs_shadow_qam1024.f        := dv/regs/tb_regs.f
regs_shadow_qam1024.top      := tb_regs
regs_shadow_qam1024.seed     := 311
regs_shadow_qam1024.params   := $(REGS_QAM1024)
regs_shadow_qam1024.plusargs := +test=regs_shadow

TESTS += regs_commit_meet_qam1024
regs_commit_meet_qam1024.f        := dv/regs/tb_regs.f
regs_commit_meet_qam1024.top      := tb_regs
regs_commit_meet_qam1024.seed     := 321
regs_commit_meet_qam1024.params   := $(REGS_QAM1024)
regs_commit_meet_qam1024.plusargs := +test=regs_commit_meet

TESTS += regs_enable_qam1024
regs_enable_qam1024.f        := dv/regs/tb_regs.f
regs_enable_qam1024.top      := tb_regs
regs_enable_qam1024.seed     := 331
regs_enable_qam1024.params   := $(REGS_QAM1024)
regs_enable_qam1024.plusargs := +test=regs_enable

TESTS += regs_reuse_qam1024
regs_reuse_qam1024.f        := dv/regs/tb_regs.f
regs_reuse_qam1024.top      := tb_regs
regs_reuse_qam1024.seed     := 341
regs_reuse_qam1024.params   := $(REGS_QAM1024)
regs_reuse_qam1024.plusargs := +test=regs_reuse

TESTS += regs_irq_qam1024
regs_irq_qam1024.f        := dv/regs/tb_regs.f
regs_irq_qam1024.top      := tb_regs
regs_irq_qam1024.seed     := 351
regs_irq_qam1024.params   := $(REGS_QAM1024)
regs_irq_qam1024.plusargs := +test=regs_irq

TESTS += regs_stats_qam1024
regs_stats_qam1024.f        := dv/regs/tb_regs.f
regs_stats_qam1024.top      := tb_regs
regs_stats_qam1024.seed     := 361
regs_stats_qam1024.params   := $(REGS_QAM1024)
regs_stats_qam1024.plusargs := +test=regs_stats

TESTS += regs_apb_qam1024
regs_apb_qam1024.f        := dv/regs/tb_regs.f
regs_apb_qam1024.top      := tb_regs
regs_apb_qam1024.seed     := 371
regs_apb_qam1024.params   := $(REGS_QAM1024)
regs_apb_qam1024.plusargs := +test=regs_apb

TESTS += regs_reset_qam1024
regs_reset_qam1024.f        := dv/regs/tb_regs.f
regs_reset_qam1024.top      := tb_regs
regs_reset_qam1024.seed     := 381
regs_reset_qam1024.params   := $(REGS_QAM1024)
regs_reset_qam1024.plusargs := +test=regs_reset
regs_reset_qam1024.dut      := tb_regs.u_dut

TESTS += regs_random_qam1024
regs_random_qam1024.f        := dv/regs/tb_regs.f
regs_random_qam1024.top      := tb_regs
regs_random_qam1024.seed     := 391
regs_random_qam1024.params   := $(REGS_QAM1024)
regs_random_qam1024.plusargs := +test=regs_random

TESTS += regs_q1024_qam1024
regs_q1024_qam1024.f        := dv/regs/tb_regs.f
regs_q1024_qam1024.top      := tb_regs
regs_q1024_qam1024.seed     := 401
regs_q1024_qam1024.params   := $(REGS_QAM1024)
regs_q1024_qam1024.plusargs := +test=regs_q1024

TESTS += regs_release_qam1024
regs_release_qam1024.f        := dv/regs/tb_regs.f
regs_release_qam1024.top      := tb_regs
regs_release_qam1024.seed     := 411
regs_release_qam1024.params   := $(REGS_QAM1024)
regs_release_qam1024.plusargs := +test=regs_release


# 8-layer option, its register bits in every build
REGS_LAYERS8 := LAYERS_MAX=8

TESTS += regs_layers
regs_layers.f        := dv/regs/tb_regs.f
regs_layers.top      := tb_regs
regs_layers.seed     := 501
regs_layers.plusargs := +test=regs_layers

TESTS += regs_layers_small
regs_layers_small.f        := dv/regs/tb_regs.f
regs_layers_small.top      := tb_regs
regs_layers_small.seed     := 502
regs_layers_small.params   := $(REGS_SMALL)
regs_layers_small.plusargs := +test=regs_layers

TESTS += regs_layers_qam1024
regs_layers_qam1024.f        := dv/regs/tb_regs.f
regs_layers_qam1024.top      := tb_regs
regs_layers_qam1024.seed     := 503
regs_layers_qam1024.params   := $(REGS_QAM1024)
regs_layers_qam1024.plusargs := +test=regs_layers


# 8-layer build

TESTS += regs_layers8
regs_layers8.f        := dv/regs/tb_regs.f
regs_layers8.top      := tb_regs
regs_layers8.seed     := 511
regs_layers8.params   := $(REGS_LAYERS8)
regs_layers8.plusargs := +test=regs_layers

TESTS += regs_layers8_qam1024
regs_layers8_qam1024.f        := dv/regs/tb_regs.f
regs_layers8_qam1024.top      := tb_regs
regs_layers8_qam1024.seed     := 512
regs_layers8_qam1024.params   := $(REGS_LAYERS8) $(REGS_QAM1024)
regs_layers8_qam1024.plusargs := +test=regs_layers

TESTS += regs_layers8_small
regs_layers8_small.f        := dv/regs/tb_regs.f
regs_layers8_small.top      := tb_regs
regs_layers8_small.seed     := 513
regs_layers8_small.params   := $(REGS_LAYERS8) $(REGS_SMALL)
regs_layers8_small.plusargs := +test=regs_layers

TESTS += regs_commit_layers8
regs_commit_layers8.f        := dv/regs/tb_regs.f
regs_commit_layers8.top      := tb_regs
regs_commit_layers8.seed     := 521
regs_commit_layers8.params   := $(REGS_LAYERS8)
regs_commit_layers8.plusargs := +test=regs_commit

TESTS += regs_shadow_layers8
regs_shadow_layers8.f        := dv/regs/tb_regs.f
regs_shadow_layers8.top      := tb_regs
regs_shadow_layers8.seed     := 522
regs_shadow_layers8.params   := $(REGS_LAYERS8)
regs_shadow_layers8.plusargs := +test=regs_shadow

TESTS += regs_commit_meet_layers8
regs_commit_meet_layers8.f        := dv/regs/tb_regs.f
regs_commit_meet_layers8.top      := tb_regs
regs_commit_meet_layers8.seed     := 523
regs_commit_meet_layers8.params   := $(REGS_LAYERS8)
regs_commit_meet_layers8.plusargs := +test=regs_commit_meet

TESTS += regs_irq_layers8
regs_irq_layers8.f        := dv/regs/tb_regs.f
regs_irq_layers8.top      := tb_regs
regs_irq_layers8.seed     := 524
regs_irq_layers8.params   := $(REGS_LAYERS8)
regs_irq_layers8.plusargs := +test=regs_irq

TESTS += regs_stats_layers8
regs_stats_layers8.f        := dv/regs/tb_regs.f
regs_stats_layers8.top      := tb_regs
regs_stats_layers8.seed     := 525
regs_stats_layers8.params   := $(REGS_LAYERS8)
regs_stats_layers8.plusargs := +test=regs_stats

TESTS += regs_apb_layers8
regs_apb_layers8.f        := dv/regs/tb_regs.f
regs_apb_layers8.top      := tb_regs
regs_apb_layers8.seed     := 526
regs_apb_layers8.params   := $(REGS_LAYERS8)
regs_apb_layers8.plusargs := +test=regs_apb

TESTS += regs_reset_layers8
regs_reset_layers8.f        := dv/regs/tb_regs.f
regs_reset_layers8.top      := tb_regs
regs_reset_layers8.seed     := 527
regs_reset_layers8.params   := $(REGS_LAYERS8)
regs_reset_layers8.plusargs := +test=regs_reset
regs_reset_layers8.dut      := tb_regs.u_dut

TESTS += regs_random_layers8
regs_random_layers8.f        := dv/regs/tb_regs.f
regs_random_layers8.top      := tb_regs
regs_random_layers8.seed     := 528
regs_random_layers8.params   := $(REGS_LAYERS8)
regs_random_layers8.plusargs := +test=regs_random

TESTS += regs_q1024_layers8
regs_q1024_layers8.f        := dv/regs/tb_regs.f
regs_q1024_layers8.top      := tb_regs
regs_q1024_layers8.seed     := 529
regs_q1024_layers8.params   := $(REGS_LAYERS8)
regs_q1024_layers8.plusargs := +test=regs_q1024

TESTS += regs_release_layers8
regs_release_layers8.f        := dv/regs/tb_regs.f
regs_release_layers8.top      := tb_regs
regs_release_layers8.seed     := 530
regs_release_layers8.params   := $(REGS_LAYERS8)
regs_release_layers8.plusargs := +test=regs_release

TESTS += regs_random_layers8_qam1024
regs_random_layers8_qam1024.f        := dv/regs/tb_regs.f
regs_random_layers8_qam1024.top      := tb_regs
regs_random_layers8_qam1024.seed     := 541
regs_random_layers8_qam1024.params   := $(REGS_LAYERS8) $(REGS_QAM1024)
regs_random_layers8_qam1024.plusargs := +test=regs_random

TESTS += regs_q1024_layers8_qam1024
regs_q1024_layers8_qam1024.f        := dv/regs/tb_regs.f
regs_q1024_layers8_qam1024.top      := tb_regs
regs_q1024_layers8_qam1024.seed     := 542
regs_q1024_layers8_qam1024.params   := $(REGS_LAYERS8) $(REGS_QAM1024)
regs_q1024_layers8_qam1024.plusargs := +test=regs_q1024

TESTS += regs_random_layers8_small
regs_random_layers8_small.f        := dv/regs/tb_regs.f
regs_random_layers8_small.top      := tb_regs
regs_random_layers8_small.seed     := 543
regs_random_layers8_small.params   := $(REGS_LAYERS8) $(REGS_SMALL)
regs_random_layers8_small.plusargs := +test=regs_random +cycles=100000

TESTS += regs_commit_layers8_small
regs_commit_layers8_small.f        := dv/regs/tb_regs.f
regs_commit_layers8_small.top      := tb_regs
regs_commit_layers8_small.seed     := 544
regs_commit_layers8_small.params   := $(REGS_LAYERS8) $(REGS_SMALL)
regs_commit_layers8_small.plusargs := +test=regs_commit


# a-priori input option, its register bits in every build
REGS_PRIOR := PRIOR_INPUT=1

TESTS += regs_prior
regs_prior.f        := dv/regs/tb_regs.f
regs_prior.top      := tb_regs
regs_prior.seed     := 601
regs_prior.plusargs := +test=regs_prior

TESTS += regs_prior_small
regs_prior_small.f        := dv/regs/tb_regs.f
regs_prior_small.top      := tb_regs
regs_prior_small.seed     := 602
regs_prior_small.params   := $(REGS_SMALL)
regs_prior_small.plusargs := +test=regs_prior

TESTS += regs_prior_layers8
regs_prior_layers8.f        := dv/regs/tb_regs.f
regs_prior_layers8.top      := tb_regs
regs_prior_layers8.seed     := 603
regs_prior_layers8.params   := $(REGS_LAYERS8)
regs_prior_layers8.plusargs := +test=regs_prior


# a-priori input build

TESTS += regs_prior_prior
regs_prior_prior.f        := dv/regs/tb_regs.f
regs_prior_prior.top      := tb_regs
regs_prior_prior.seed     := 611
regs_prior_prior.params   := $(REGS_PRIOR)
regs_prior_prior.plusargs := +test=regs_prior

TESTS += regs_prior_prior_llr6
regs_prior_prior_llr6.f        := dv/regs/tb_regs.f
regs_prior_prior_llr6.top      := tb_regs
regs_prior_prior_llr6.seed     := 612
regs_prior_prior_llr6.params   := $(REGS_PRIOR) $(REGS_LLR6)
regs_prior_prior_llr6.plusargs := +test=regs_prior

TESTS += regs_prior_prior_qam1024
regs_prior_prior_qam1024.f        := dv/regs/tb_regs.f
regs_prior_prior_qam1024.top      := tb_regs
regs_prior_prior_qam1024.seed     := 613
regs_prior_prior_qam1024.params   := $(REGS_PRIOR) $(REGS_QAM1024)
regs_prior_prior_qam1024.plusargs := +test=regs_prior

TESTS += regs_prior_prior_layers8
regs_prior_prior_layers8.f        := dv/regs/tb_regs.f
regs_prior_prior_layers8.top      := tb_regs
regs_prior_prior_layers8.seed     := 614
regs_prior_prior_layers8.params   := $(REGS_PRIOR) $(REGS_LAYERS8)
regs_prior_prior_layers8.plusargs := +test=regs_prior

TESTS += regs_commit_prior
regs_commit_prior.f        := dv/regs/tb_regs.f
regs_commit_prior.top      := tb_regs
regs_commit_prior.seed     := 621
regs_commit_prior.params   := $(REGS_PRIOR)
regs_commit_prior.plusargs := +test=regs_commit

TESTS += regs_shadow_prior
regs_shadow_prior.f        := dv/regs/tb_regs.f
regs_shadow_prior.top      := tb_regs
regs_shadow_prior.seed     := 622
regs_shadow_prior.params   := $(REGS_PRIOR)
regs_shadow_prior.plusargs := +test=regs_shadow

TESTS += regs_commit_meet_prior
regs_commit_meet_prior.f        := dv/regs/tb_regs.f
regs_commit_meet_prior.top      := tb_regs
regs_commit_meet_prior.seed     := 623
regs_commit_meet_prior.params   := $(REGS_PRIOR)
regs_commit_meet_prior.plusargs := +test=regs_commit_meet

TESTS += regs_irq_prior
regs_irq_prior.f        := dv/regs/tb_regs.f
regs_irq_prior.top      := tb_regs
regs_irq_prior.seed     := 624
regs_irq_prior.params   := $(REGS_PRIOR)
regs_irq_prior.plusargs := +test=regs_irq

TESTS += regs_apb_prior
regs_apb_prior.f        := dv/regs/tb_regs.f
regs_apb_prior.top      := tb_regs
regs_apb_prior.seed     := 625
regs_apb_prior.params   := $(REGS_PRIOR)
regs_apb_prior.plusargs := +test=regs_apb

TESTS += regs_reset_prior
regs_reset_prior.f        := dv/regs/tb_regs.f
regs_reset_prior.top      := tb_regs
regs_reset_prior.seed     := 626
regs_reset_prior.params   := $(REGS_PRIOR)
regs_reset_prior.plusargs := +test=regs_reset
regs_reset_prior.dut      := tb_regs.u_dut

TESTS += regs_random_prior
regs_random_prior.f        := dv/regs/tb_regs.f
regs_random_prior.top      := tb_regs
regs_random_prior.seed     := 627
regs_random_prior.params   := $(REGS_PRIOR)
regs_random_prior.plusargs := +test=regs_random

TESTS += regs_random_prior_qam1024
regs_random_prior_qam1024.f        := dv/regs/tb_regs.f
regs_random_prior_qam1024.top      := tb_regs
regs_random_prior_qam1024.seed     := 628
regs_random_prior_qam1024.params   := $(REGS_PRIOR) $(REGS_QAM1024)
regs_random_prior_qam1024.plusargs := +test=regs_random

TESTS += regs_random_prior_layers8
regs_random_prior_layers8.f        := dv/regs/tb_regs.f
regs_random_prior_layers8.top      := tb_regs
regs_random_prior_layers8.seed     := 629
regs_random_prior_layers8.params   := $(REGS_PRIOR) $(REGS_LAYERS8)
regs_random_prior_layers8.plusargs := +test=regs_random

TESTS += regs_q1024_prior
regs_q1024_prior.f        := dv/regs/tb_regs.f
regs_q1024_prior.top      := tb_regs
regs_q1024_prior.seed     := 630
regs_q1024_prior.params   := $(REGS_PRIOR)
regs_q1024_prior.plusargs := +test=regs_q1024

TESTS += regs_layers_prior
regs_layers_prior.f        := dv/regs/tb_regs.f
regs_layers_prior.top      := tb_regs
regs_layers_prior.seed     := 631
regs_layers_prior.params   := $(REGS_PRIOR)
regs_layers_prior.plusargs := +test=regs_layers

TESTS += regs_release_prior
regs_release_prior.f        := dv/regs/tb_regs.f
regs_release_prior.top      := tb_regs
regs_release_prior.seed     := 632
regs_release_prior.params   := $(REGS_PRIOR)
regs_release_prior.plusargs := +test=regs_release
