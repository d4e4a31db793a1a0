rtl/front/anp_chan_ingest_chk.sv
rtl/front/anp_chan_ingest_frame_chk.sv
rtl/front/anp_matrix_store_chk.sv
rtl/front/anp_rotate_chk.sv
rtl/front/anp_front_bind.sv
rtl/front/anp_chan_ingest_frame_bind.sv
