rtl/anp_pkg.sv
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/front/front.f
-f rtl/qr/qr.f
-f rtl/search/search.f
-f rtl/back/back.f
rtl/anp_top.sv
-f rtl/common/common_chk.f
-f rtl/regs/regs_chk.f
-f rtl/front/front_chk.f
-f rtl/qr/qr_chk.f
-f rtl/search/search_chk.f
-f rtl/back/back_chk.f
dv/top/tb_top_apb_driver.sv
dv/top/tb_top_stream_driver.sv
dv/top/tb_top_out_checker.sv
dv/top/tb_top_reg_checker.sv
dv/top/tb_top.sv
