rtl/anp_pkg.sv
rtl/front/anp_prior_map.sv
dv/front/tb_prior_map.sv
