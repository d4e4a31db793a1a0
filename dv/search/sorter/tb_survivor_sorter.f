rtl/anp_pkg.sv
rtl/search/anp_search_chk_pkg.sv
rtl/common/anp_chk_reset.sv
rtl/search/anp_batcher_merge.sv
rtl/search/anp_rank_sort.sv
rtl/search/anp_feedback_merge.sv
rtl/search/anp_survivor_sorter.sv
rtl/search/anp_survivor_sorter_chk.sv
rtl/search/anp_survivor_sorter_bind.sv
rtl/search/anp_rank_sort_chk.sv
rtl/search/anp_rank_sort_bind.sv
dv/search/sorter/tb_survivor_sorter.sv
