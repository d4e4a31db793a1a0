rtl/anp_pkg.sv
rtl/search/anp_search_chk_pkg.sv
rtl/common/anp_chk_reset.sv
rtl/search/anp_rank_sort.sv
rtl/search/anp_rank_sort_chk.sv
rtl/search/anp_rank_sort_bind.sv
dv/search/rank/tb_rank_sort.sv
