rtl/front/anp_chan_ingest.sv
rtl/front/anp_chan_ingest_frame.sv
rtl/front/anp_matrix_store.sv
rtl/front/anp_rotate_mult.sv
rtl/front/anp_prior_map.sv
rtl/front/anp_rotate.sv
