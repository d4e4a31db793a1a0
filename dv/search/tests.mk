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
