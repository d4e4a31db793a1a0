# while stage s-1 is idle with its first flag left set, its parameters already
# equal those of stage s, so the extra copies of the mutant change nothing for
# vectors that open with a first beat. The wrapper supplies that framing. The
# parameter and control pipelines stay unmatched, so every partition that reads
# them holds both copies. PDR still reports a trace on mul_w around a reset with
# beats in flight, which is not yet explained, so the row stays in CI.

[gold]
read_slang rtl/anp_pkg.sv rtl/search/anp_level_cancel.sv rtl/search/anp_level_pe.sv dv/mutants/equiv/m05/anp_level_pe_framed.sv --top anp_level_pe_framed
prep -top anp_level_pe_framed
memory_map
flatten

[gate]
read_slang build/mutants_equiv/m05/tree/rtl/anp_pkg.sv build/mutants_equiv/m05/tree/rtl/search/anp_level_cancel.sv build/mutants_equiv/m05/tree/rtl/search/anp_level_pe.sv dv/mutants/equiv/m05/anp_level_pe_framed.sv --top anp_level_pe_framed
prep -top anp_level_pe_framed
memory_map
flatten

[match *]
gold-nomatch started_q,first_framed,u_pe.lane_pe_first
gold-nomatch u_pe.stage_valid*,u_pe.stage_first*,u_pe.stage_params*,u_pe.g_cancel.u_cancel.stage_valid_*,u_pe.g_cancel.u_cancel.stage_first_*

# sat settles the plain partitions quickly and gives up on the multipliers and
# the parameter pipeline, which PDR then takes
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
