dv/gate/tb_gate_x_chk.sv
dv/gate/tb_gate_bind.sv
dv/top/tb_top_apb_driver.sv
dv/top/tb_top_stream_driver.sv
dv/top/tb_top_out_checker.sv
dv/top/tb_top_reg_checker.sv
dv/top/tb_top.sv
