-f build/anp.f
-f build/anp_chk.f
dv/top/tb_top_apb_driver.sv
dv/top/tb_top_stream_driver.sv
dv/top/tb_top_out_checker.sv
dv/top/tb_top.sv
