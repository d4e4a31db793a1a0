rtl/anp_pkg.sv
rtl/regs/anp_regs_stats.sv
rtl/regs/anp_regs.sv
rtl/common/anp_chk_reset.sv
rtl/regs/anp_regs_chk.sv
rtl/regs/anp_regs_stats_chk.sv
rtl/regs/anp_regs_bind.sv
dv/regs/tb_regs_pkg.sv
dv/regs/tb_regs_model.sv
dv/regs/tb_regs.sv
