rtl/common/anp_reset_sync.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/common/anp_ram_1r1w.sv
rtl/common/anp_fifo.sv
rtl/common/anp_skid.sv
rtl/common/anp_input_stage.sv
