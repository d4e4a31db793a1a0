rtl/anp_pkg.sv
rtl/common/anp_skid.sv
rtl/common/anp_fifo.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/front/anp_chan_ingest_frame.sv
rtl/front/anp_chan_ingest.sv
rtl/front/anp_matrix_store.sv
rtl/front/anp_rotate_mult.sv
rtl/front/anp_rotate.sv
dv/formal/config/anp_config_formal.sv
dv/formal/config/anp_config_chk.sv
dv/formal/config/tb_config.sv
