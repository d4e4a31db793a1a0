rtl/anp_pkg.sv
rtl/common/anp_reset_sync.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/common/anp_ram_1r1w.sv
rtl/common/anp_fifo.sv
rtl/common/anp_skid.sv
rtl/qr/anp_qr_pkg.sv
rtl/qr/anp_qr_seed.sv
rtl/qr/anp_qr_isqrt.sv
rtl/qr/anp_qr_rsqrt.sv
rtl/qr/anp_qr_scale.sv
rtl/qr/anp_qr_step.sv
rtl/qr/anp_qr.sv
rtl/common/anp_chk_reset.sv
rtl/common/anp_reset_sync_chk.sv
rtl/common/anp_ram_sp_chk.sv
rtl/common/anp_ram_1r1w_chk.sv
rtl/common/anp_fifo_chk.sv
rtl/common/anp_skid_chk.sv
rtl/common/anp_common_bind.sv
rtl/qr/anp_qr_chk.sv
rtl/qr/anp_qr_step_chk.sv
rtl/qr/anp_qr_bind.sv
dv/qr/tb_anp_qr.sv
