rtl/anp_pkg.sv
rtl/common/anp_fifo.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_1r1w.sv
rtl/back/anp_dispatch.sv
dv/formal/reorder/anp_reorder_formal.sv
dv/formal/reorder/anp_reorder_chk.sv
dv/formal/reorder/tb_reorder.sv
