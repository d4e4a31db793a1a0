rtl/back/anp_llr_soft.sv
rtl/back/anp_llr_gen.sv
rtl/back/anp_dispatch.sv
rtl/back/anp_out_pack.sv
