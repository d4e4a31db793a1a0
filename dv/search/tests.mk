# survivor sorter
TESTS += sorter_c4
sorter_c4.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c4.top      := tb_survivor_sorter
sorter_c4.seed     := 1
sorter_c4.params   := CHILDREN=4 KMAX=32
sorter_c4.plusargs := +seed=1

TESTS += sorter_c8
sorter_c8.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c8.top      := tb_survivor_sorter
sorter_c8.seed     := 2
sorter_c8.params   := CHILDREN=8 KMAX=32
sorter_c8.plusargs := +seed=2

TESTS += sorter_c2
sorter_c2.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c2.top      := tb_survivor_sorter
sorter_c2.seed     := 3
sorter_c2.params   := CHILDREN=2 KMAX=32
sorter_c2.plusargs := +seed=3

TESTS += sorter_kmax4
sorter_kmax4.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_kmax4.top      := tb_survivor_sorter
sorter_kmax4.seed     := 4
sorter_kmax4.params   := CHILDREN=4 KMAX=4
sorter_kmax4.plusargs := +seed=4

TESTS += sorter_c4_no_qam256
sorter_c4_no_qam256.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c4_no_qam256.top      := tb_survivor_sorter
sorter_c4_no_qam256.seed     := 5
sorter_c4_no_qam256.params   := CHILDREN=4 KMAX=32 QAM256=0
sorter_c4_no_qam256.plusargs := +seed=5

# the wider survivor entry of the 1024-QAM build
TESTS += sorter_c4_q1024
sorter_c4_q1024.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c4_q1024.top      := tb_survivor_sorter
sorter_c4_q1024.seed     := 6
sorter_c4_q1024.params   := CHILDREN=4 KMAX=32 QAM1024=1
sorter_c4_q1024.plusargs := +seed=6

TESTS += sorter_c8_q1024
sorter_c8_q1024.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c8_q1024.top      := tb_survivor_sorter
sorter_c8_q1024.seed     := 7
sorter_c8_q1024.params   := CHILDREN=8 KMAX=32 QAM1024=1
sorter_c8_q1024.plusargs := +seed=7

# the survivor entry of the 8-layer build, alone and with 1024-QAM
TESTS += sorter_c4_l8
sorter_c4_l8.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c4_l8.top      := tb_survivor_sorter
sorter_c4_l8.seed     := 8
sorter_c4_l8.params   := CHILDREN=4 KMAX=32 LAYERS_MAX=8
sorter_c4_l8.plusargs := +seed=8

TESTS += sorter_c8_l8_q1024
sorter_c8_l8_q1024.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c8_l8_q1024.top      := tb_survivor_sorter
sorter_c8_l8_q1024.seed     := 9
sorter_c8_l8_q1024.params   := CHILDREN=8 KMAX=32 QAM1024=1 LAYERS_MAX=8
sorter_c8_l8_q1024.plusargs := +seed=9

# rank sort of the prior build against a stable software sort, random and tied blocks
TESTS += rank_sort_16
rank_sort_16.f        := dv/search/rank/tb_rank_sort.f
rank_sort_16.top      := tb_rank_sort
rank_sort_16.seed     := 101
rank_sort_16.params   := ENTRIES=16 ENTRY_W=87
rank_sort_16.plusargs := +seed=101

TESTS += rank_sort_8
rank_sort_8.f        := dv/search/rank/tb_rank_sort.f
rank_sort_8.top      := tb_rank_sort
rank_sort_8.seed     := 102
rank_sort_8.params   := ENTRIES=8 ENTRY_W=87
rank_sort_8.plusargs := +seed=102

TESTS += rank_sort_4_l8_q1024
rank_sort_4_l8_q1024.f        := dv/search/rank/tb_rank_sort.f
rank_sort_4_l8_q1024.top      := tb_rank_sort
rank_sort_4_l8_q1024.seed     := 103
rank_sort_4_l8_q1024.params   := ENTRIES=4 ENTRY_W=145
rank_sort_4_l8_q1024.plusargs := +seed=103

# survivor sorter of the prior build, blocks in any order
TESTS += sorter_c4_prior
sorter_c4_prior.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c4_prior.top      := tb_survivor_sorter
sorter_c4_prior.seed     := 111
sorter_c4_prior.params   := CHILDREN=4 KMAX=32 PRIOR_INPUT=1
sorter_c4_prior.plusargs := +seed=111

TESTS += sorter_c8_prior
sorter_c8_prior.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c8_prior.top      := tb_survivor_sorter
sorter_c8_prior.seed     := 112
sorter_c8_prior.params   := CHILDREN=8 KMAX=32 PRIOR_INPUT=1
sorter_c8_prior.plusargs := +seed=112

TESTS += sorter_c2_prior
sorter_c2_prior.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c2_prior.top      := tb_survivor_sorter
sorter_c2_prior.seed     := 113
sorter_c2_prior.params   := CHILDREN=2 KMAX=32 PRIOR_INPUT=1
sorter_c2_prior.plusargs := +seed=113

TESTS += sorter_kmax4_prior
sorter_kmax4_prior.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_kmax4_prior.top      := tb_survivor_sorter
sorter_kmax4_prior.seed     := 114
sorter_kmax4_prior.params   := CHILDREN=4 KMAX=4 PRIOR_INPUT=1
sorter_kmax4_prior.plusargs := +seed=114

TESTS += sorter_c8_prior_l8_q1024
sorter_c8_prior_l8_q1024.f        := dv/search/sorter/tb_survivor_sorter.f
sorter_c8_prior_l8_q1024.top      := tb_survivor_sorter
sorter_c8_prior_l8_q1024.seed     := 115
sorter_c8_prior_l8_q1024.params   := CHILDREN=8 KMAX=32 QAM1024=1 LAYERS_MAX=8 PRIOR_INPUT=1
sorter_c8_prior_l8_q1024.plusargs := +seed=115
