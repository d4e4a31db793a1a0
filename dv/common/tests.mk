# reset synchronizer
TESTS += common_reset_sync
common_reset_sync.f    := dv/common/anp_common_tb.f
common_reset_sync.top  := anp_reset_sync_tb
common_reset_sync.seed := 11

TESTS += common_reset_sync_3
common_reset_sync_3.f      := dv/common/anp_common_tb.f
common_reset_sync_3.top    := anp_reset_sync_tb
common_reset_sync_3.seed   := 12
common_reset_sync_3.params := STAGES=3

# fifo
TESTS += common_fifo_depth4
common_fifo_depth4.f    := dv/common/anp_common_tb.f
common_fifo_depth4.top  := anp_fifo_tb
common_fifo_depth4.seed := 21
common_fifo_depth4.dut  := anp_fifo

TESTS += common_fifo_depth5
common_fifo_depth5.f      := dv/common/anp_common_tb.f
common_fifo_depth5.top    := anp_fifo_tb
common_fifo_depth5.seed   := 22
common_fifo_depth5.params := DEPTH=5 WIDTH=40
common_fifo_depth5.dut    := anp_fifo

TESTS += common_fifo_depth1
common_fifo_depth1.f      := dv/common/anp_common_tb.f
common_fifo_depth1.top    := anp_fifo_tb
common_fifo_depth1.seed   := 23
common_fifo_depth1.params := DEPTH=1 WIDTH=8
common_fifo_depth1.dut    := anp_fifo

# skid buffer
TESTS += common_skid
common_skid.f    := dv/common/anp_common_tb.f
common_skid.top  := anp_skid_tb
common_skid.seed := 31
common_skid.dut  := anp_skid

TESTS += common_skid_wide
common_skid_wide.f      := dv/common/anp_common_tb.f
common_skid_wide.top    := anp_skid_tb
common_skid_wide.seed   := 32
common_skid_wide.params := WIDTH=100
common_skid_wide.dut    := anp_skid

# input stages with a registered ready, under backpressure and resets in traffic
TESTS += common_input_stage
common_input_stage.f    := dv/common/anp_common_tb.f
common_input_stage.top  := anp_input_stage_tb
common_input_stage.seed := 33
common_input_stage.dut  := anp_input_stage

TESTS += common_input_stage_single
common_input_stage_single.f      := dv/common/anp_common_tb.f
common_input_stage_single.top    := anp_input_stage_tb
common_input_stage_single.seed   := 34
common_input_stage_single.params := DEPTH=1 WIDTH=265
common_input_stage_single.dut    := anp_input_stage

TESTS += common_input_stage_spaced
common_input_stage_spaced.f      := dv/common/anp_common_tb.f
common_input_stage_spaced.top    := anp_input_stage_tb
common_input_stage_spaced.seed   := 35
common_input_stage_spaced.params := DEPTH=2 SPACED=1
common_input_stage_spaced.dut    := anp_input_stage

# rams in flops
TESTS += common_ram_sp
common_ram_sp.f    := dv/common/anp_common_tb.f
common_ram_sp.top  := anp_ram_sp_tb
common_ram_sp.seed := 41

TESTS += common_ram_1r1w
common_ram_1r1w.f    := dv/common/anp_common_tb.f
common_ram_1r1w.top  := anp_ram_1r1w_tb
common_ram_1r1w.seed := 42

# rams on macro models, tiled over width and depth, with the macro shape the
# wrapper must pick for the least area
TESTS += common_ram_sp_macros
common_ram_sp_macros.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros.top    := anp_ram_sp_tb
common_ram_sp_macros.seed   := 43
common_ram_sp_macros.params := WIDTH=70 DEPTH=300 MACRO_DEPTH=64 MACRO_WIDTH=25

TESTS += common_ram_sp_macros_deep
common_ram_sp_macros_deep.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_deep.top    := anp_ram_sp_tb
common_ram_sp_macros_deep.seed   := 44
common_ram_sp_macros_deep.params := WIDTH=40 DEPTH=2500 MACRO_DEPTH=512 MACRO_WIDTH=8

TESTS += common_ram_sp_macros_wide
common_ram_sp_macros_wide.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_wide.top    := anp_ram_sp_tb
common_ram_sp_macros_wide.seed   := 45
common_ram_sp_macros_wide.params := WIDTH=300 DEPTH=40 MACRO_DEPTH=64 MACRO_WIDTH=28

TESTS += common_ram_1r1w_macros
common_ram_1r1w_macros.f      := dv/common/anp_common_macros_tb.f
common_ram_1r1w_macros.top    := anp_ram_1r1w_tb
common_ram_1r1w_macros.seed   := 46
common_ram_1r1w_macros.params := WIDTH=100 DEPTH=200 MACRO_DEPTH=128 MACRO_WIDTH=64

TESTS += common_ram_1r1w_macros_small
common_ram_1r1w_macros_small.f      := dv/common/anp_common_macros_tb.f
common_ram_1r1w_macros_small.top    := anp_ram_1r1w_tb
common_ram_1r1w_macros_small.seed   := 47
common_ram_1r1w_macros_small.params := WIDTH=150 DEPTH=30 MACRO_DEPTH=32 MACRO_WIDTH=46

# shapes of the shipped builds
TESTS += common_ram_sp_macros_store
common_ram_sp_macros_store.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_store.top    := anp_ram_sp_tb
common_ram_sp_macros_store.seed   := 48
common_ram_sp_macros_store.params := WIDTH=1555 DEPTH=1024 MACRO_DEPTH=256 MACRO_WIDTH=256

TESTS += common_ram_sp_macros_store_256
common_ram_sp_macros_store_256.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_store_256.top    := anp_ram_sp_tb
common_ram_sp_macros_store_256.seed   := 49
common_ram_sp_macros_store_256.params := WIDTH=1555 DEPTH=256 MACRO_DEPTH=256 MACRO_WIDTH=256

TESTS += common_ram_sp_macros_store_64
common_ram_sp_macros_store_64.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_store_64.top    := anp_ram_sp_tb
common_ram_sp_macros_store_64.seed   := 50
common_ram_sp_macros_store_64.params := WIDTH=1555 DEPTH=64 MACRO_DEPTH=32 MACRO_WIDTH=46

TESTS += common_ram_1r1w_macros_dispatch
common_ram_1r1w_macros_dispatch.f      := dv/common/anp_common_macros_tb.f
common_ram_1r1w_macros_dispatch.top    := anp_ram_1r1w_tb
common_ram_1r1w_macros_dispatch.seed   := 51
common_ram_1r1w_macros_dispatch.params := WIDTH=305 DEPTH=32 MACRO_DEPTH=32 MACRO_WIDTH=46

# the other macro shapes
TESTS += common_ram_sp_macros_64x20
common_ram_sp_macros_64x20.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_64x20.top    := anp_ram_sp_tb
common_ram_sp_macros_64x20.seed   := 52
common_ram_sp_macros_64x20.params := WIDTH=35 DEPTH=192 MACRO_DEPTH=64 MACRO_WIDTH=20

TESTS += common_ram_sp_macros_64x21
common_ram_sp_macros_64x21.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_64x21.top    := anp_ram_sp_tb
common_ram_sp_macros_64x21.seed   := 53
common_ram_sp_macros_64x21.params := WIDTH=41 DEPTH=192 MACRO_DEPTH=64 MACRO_WIDTH=21

TESTS += common_ram_sp_macros_64x22
common_ram_sp_macros_64x22.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_64x22.top    := anp_ram_sp_tb
common_ram_sp_macros_64x22.seed   := 54
common_ram_sp_macros_64x22.params := WIDTH=65 DEPTH=80 MACRO_DEPTH=64 MACRO_WIDTH=22

TESTS += common_ram_sp_macros_128x64
common_ram_sp_macros_128x64.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_128x64.top    := anp_ram_sp_tb
common_ram_sp_macros_128x64.seed   := 55
common_ram_sp_macros_128x64.params := WIDTH=93 DEPTH=300 MACRO_DEPTH=128 MACRO_WIDTH=64

TESTS += common_ram_sp_macros_256x32
common_ram_sp_macros_256x32.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_256x32.top    := anp_ram_sp_tb
common_ram_sp_macros_256x32.seed   := 56
common_ram_sp_macros_256x32.params := WIDTH=73 DEPTH=400 MACRO_DEPTH=256 MACRO_WIDTH=32

TESTS += common_ram_sp_macros_256x34
common_ram_sp_macros_256x34.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_256x34.top    := anp_ram_sp_tb
common_ram_sp_macros_256x34.seed   := 57
common_ram_sp_macros_256x34.params := WIDTH=67 DEPTH=300 MACRO_DEPTH=256 MACRO_WIDTH=34

TESTS += common_ram_sp_macros_256x64
common_ram_sp_macros_256x64.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_256x64.top    := anp_ram_sp_tb
common_ram_sp_macros_256x64.seed   := 58
common_ram_sp_macros_256x64.params := WIDTH=161 DEPTH=400 MACRO_DEPTH=256 MACRO_WIDTH=64

TESTS += common_ram_sp_macros_256x128
common_ram_sp_macros_256x128.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_256x128.top    := anp_ram_sp_tb
common_ram_sp_macros_256x128.seed   := 59
common_ram_sp_macros_256x128.params := WIDTH=321 DEPTH=400 MACRO_DEPTH=256 MACRO_WIDTH=128

TESTS += common_ram_sp_macros_2048x39
common_ram_sp_macros_2048x39.f      := dv/common/anp_common_macros_tb.f
common_ram_sp_macros_2048x39.top    := anp_ram_sp_tb
common_ram_sp_macros_2048x39.seed   := 60
common_ram_sp_macros_2048x39.params := WIDTH=69 DEPTH=2500 MACRO_DEPTH=2048 MACRO_WIDTH=39

TESTS += common_ram_1r1w_macros_64x64
common_ram_1r1w_macros_64x64.f      := dv/common/anp_common_macros_tb.f
common_ram_1r1w_macros_64x64.top    := anp_ram_1r1w_tb
common_ram_1r1w_macros_64x64.seed   := 61
common_ram_1r1w_macros_64x64.params := WIDTH=82 DEPTH=50 MACRO_DEPTH=64 MACRO_WIDTH=64
