+define+ANP_SYNTH_MACROS
-f rtl/common/models/models.f
-f dv/top/tb_top.f
