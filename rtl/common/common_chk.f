rtl/common/anp_chk_reset.sv
rtl/common/anp_reset_sync_chk.sv
rtl/common/anp_ram_sp_chk.sv
rtl/common/anp_ram_1r1w_chk.sv
rtl/common/anp_fifo_chk.sv
rtl/common/anp_skid_chk.sv
rtl/common/anp_input_stage_chk.sv
rtl/common/anp_common_bind.sv
