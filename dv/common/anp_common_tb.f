-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/common/anp_reset_sync_tb.sv
dv/common/anp_fifo_tb.sv
dv/common/anp_skid_tb.sv
dv/common/anp_input_stage_tb.sv
dv/common/anp_ram_sp_tb.sv
dv/common/anp_ram_1r1w_tb.sv
