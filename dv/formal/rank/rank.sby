[tasks]
prove
prove_each
cover

[options]
prove: mode prove
prove_each: mode prove
cover: mode cover
depth 4

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top anp_rank_sort_formal -G ENTRIES=8 -G KEY_W=4 -G ENTRY_W=6 -G SIDE_W=6 anp_pkg.sv anp_rank_sort.sv anp_rank_sort_formal.sv
prove_each: read_slang --top anp_rank_sort_formal -G ENTRIES=8 -G KEY_W=4 -G ENTRY_W=6 -G SIDE_W=6 -G FREE_PROBE=0 anp_pkg.sv anp_rank_sort.sv anp_rank_sort_formal.sv
cover: read_slang --top anp_rank_sort_formal -G ENTRIES=8 -G KEY_W=4 -G ENTRY_W=6 -G SIDE_W=6 anp_pkg.sv anp_rank_sort.sv anp_rank_sort_formal.sv
prep -top anp_rank_sort_formal

[files]
rtl/anp_pkg.sv
rtl/search/anp_rank_sort.sv
dv/formal/rank/anp_rank_sort_formal.sv
