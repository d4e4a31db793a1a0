rtl/anp_pkg.sv
rtl/search/anp_search_chk_pkg.sv
rtl/common/anp_chk_reset.sv
rtl/common/anp_reset_sync.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/common/anp_ram_1r1w.sv
rtl/common/anp_fifo.sv
rtl/common/anp_skid.sv
rtl/common/anp_reset_sync_chk.sv
rtl/common/anp_ram_sp_chk.sv
rtl/common/anp_ram_1r1w_chk.sv
rtl/common/anp_fifo_chk.sv
rtl/common/anp_skid_chk.sv
rtl/common/anp_common_bind.sv
rtl/search/anp_batcher_merge.sv
rtl/search/anp_rank_sort.sv
rtl/search/anp_feedback_merge.sv
rtl/search/anp_survivor_sorter.sv
rtl/search/anp_survivor_sorter_chk.sv
rtl/search/anp_survivor_sorter_bind.sv
rtl/search/anp_rank_sort_chk.sv
rtl/search/anp_rank_sort_bind.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
rtl/search/anp_search_lane.sv
rtl/search/anp_level_pe_chk.sv
rtl/search/anp_level_pe_bind.sv
rtl/search/anp_search_lane_chk.sv
rtl/search/anp_search_lane_bind.sv
dv/search/level/tb_search_lane.sv
