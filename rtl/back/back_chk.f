rtl/back/anp_llr_gen_chk.sv
rtl/back/anp_dispatch_chk.sv
rtl/back/anp_out_pack_chk.sv
rtl/back/anp_back_bind.sv
