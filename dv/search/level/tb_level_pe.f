rtl/anp_pkg.sv
rtl/search/anp_search_chk_pkg.sv
rtl/common/anp_chk_reset.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
rtl/search/anp_level_pe_chk.sv
rtl/search/anp_level_pe_bind.sv
dv/search/level/tb_level_pe.sv
