+define+ANP_SYNTH_MACROS
-f rtl/common/models/models.f
-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/common/anp_ram_sp_tb.sv
dv/common/anp_ram_1r1w_tb.sv
