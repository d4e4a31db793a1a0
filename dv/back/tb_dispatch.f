rtl/anp_pkg.sv
rtl/common/anp_reset_sync.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/common/anp_ram_1r1w.sv
rtl/common/anp_fifo.sv
rtl/common/anp_skid.sv
rtl/back/anp_llr_soft.sv
rtl/back/anp_llr_gen.sv
rtl/back/anp_dispatch.sv
rtl/back/anp_out_pack.sv
rtl/common/anp_chk_reset.sv
rtl/common/anp_reset_sync_chk.sv
rtl/common/anp_ram_sp_chk.sv
rtl/common/anp_ram_1r1w_chk.sv
rtl/common/anp_fifo_chk.sv
rtl/common/anp_skid_chk.sv
rtl/common/anp_common_bind.sv
rtl/back/anp_llr_gen_chk.sv
rtl/back/anp_dispatch_chk.sv
rtl/back/anp_out_pack_chk.sv
rtl/back/anp_back_bind.sv
dv/back/tb_dispatch.sv
