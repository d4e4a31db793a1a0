[tasks]
prove
prove_c4
prove_prior
prove_prior_c4
cover

[options]
prove: mode prove
prove_c4: mode prove
prove_prior: mode prove
prove_prior_c4: mode prove
cover: mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top anp_survivor_sorter_formal -G CHILDREN=2 -G KMAX=4 -G K_W=3 -G KEY_W=4 -G ENTRY_W=6 anp_pkg.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_survivor_sorter_formal.sv
prove_c4: read_slang --top anp_survivor_sorter_formal -G CHILDREN=4 -G KMAX=4 -G K_W=3 -G KEY_W=4 -G ENTRY_W=6 anp_pkg.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_survivor_sorter_formal.sv
prove_prior: read_slang --top anp_survivor_sorter_formal -G CHILDREN=2 -G KMAX=4 -G K_W=3 -G KEY_W=4 -G ENTRY_W=6 -G PRIOR_INPUT=1 anp_pkg.sv anp_rank_sort.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_survivor_sorter_formal.sv
prove_prior_c4: read_slang --top anp_survivor_sorter_formal -G CHILDREN=4 -G KMAX=4 -G K_W=3 -G KEY_W=4 -G ENTRY_W=6 -G PRIOR_INPUT=1 anp_pkg.sv anp_rank_sort.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_survivor_sorter_formal.sv
cover: read_slang --top anp_survivor_sorter_formal -G CHILDREN=2 -G KMAX=4 -G K_W=3 -G KEY_W=4 -G ENTRY_W=6 anp_pkg.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_survivor_sorter_formal.sv
prep -top anp_survivor_sorter_formal

[files]
rtl/anp_pkg.sv
rtl/search/anp_batcher_merge.sv
rtl/search/anp_rank_sort.sv
rtl/search/anp_feedback_merge.sv
rtl/search/anp_survivor_sorter.sv
dv/formal/sorter/anp_survivor_sorter_formal.sv
