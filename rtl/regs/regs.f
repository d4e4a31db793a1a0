rtl/regs/anp_regs_stats.sv
rtl/regs/anp_regs.sv
