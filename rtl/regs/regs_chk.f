rtl/regs/anp_regs_chk.sv
rtl/regs/anp_regs_stats_chk.sv
rtl/regs/anp_regs_bind.sv
