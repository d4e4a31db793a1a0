rtl/search/anp_batcher_merge.sv
rtl/search/anp_rank_sort.sv
rtl/search/anp_feedback_merge.sv
rtl/search/anp_survivor_sorter.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
rtl/search/anp_search_lane.sv
