rtl/search/anp_search_chk_pkg.sv
rtl/search/anp_survivor_sorter_chk.sv
rtl/search/anp_survivor_sorter_bind.sv
rtl/search/anp_rank_sort_chk.sv
rtl/search/anp_rank_sort_bind.sv
rtl/search/anp_level_pe_chk.sv
rtl/search/anp_level_pe_bind.sv
rtl/search/anp_search_lane_chk.sv
rtl/search/anp_search_lane_bind.sv
