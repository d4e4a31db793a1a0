dv/model/tb_pass_file.sv
