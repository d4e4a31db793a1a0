rtl/qr/anp_qr_pkg.sv
rtl/qr/anp_qr_seed.sv
rtl/qr/anp_qr_isqrt.sv
rtl/qr/anp_qr_rsqrt.sv
rtl/qr/anp_qr_scale.sv
rtl/qr/anp_qr_step.sv
rtl/qr/anp_qr.sv
