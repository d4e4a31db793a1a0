rtl/qr/anp_qr_chk.sv
rtl/qr/anp_qr_step_chk.sv
rtl/qr/anp_qr_bind.sv
