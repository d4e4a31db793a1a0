rtl/anp_pkg.sv
rtl/common/anp_reset_sync.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/common/anp_ram_1r1w.sv
rtl/common/anp_fifo.sv
rtl/common/anp_skid.sv
rtl/front/anp_chan_ingest.sv
rtl/front/anp_matrix_store.sv
rtl/front/anp_rotate_mult.sv
rtl/front/anp_prior_map.sv
rtl/front/anp_rotate.sv
rtl/common/anp_chk_reset.sv
rtl/common/anp_reset_sync_chk.sv
rtl/common/anp_ram_sp_chk.sv
rtl/common/anp_ram_1r1w_chk.sv
rtl/common/anp_fifo_chk.sv
rtl/common/anp_skid_chk.sv
rtl/common/anp_common_bind.sv
rtl/front/anp_chan_ingest_chk.sv
rtl/front/anp_matrix_store_chk.sv
rtl/front/anp_rotate_chk.sv
rtl/front/anp_front_bind.sv
dv/front/tb_rotate.sv
