[tasks]
lane lane_tasks
lane_no256 lane_tasks
lane_q1024 lane_tasks
lane_l8 lane_tasks
lane_l8_no256 lane_tasks
lane_l8_q1024 lane_tasks
level1 element
level3 element
level5 element
level7 element
level1_no256 element
level3_no256 element
level5_no256 element
level7_no256 element
level1_q1024 element
level3_q1024 element
level5_q1024 element
level7_q1024 element
level1_l8 element
level3_l8 element
level5_l8 element
level7_l8 element
level9_l8 element
level11_l8 element
level13_l8 element
level15_l8 element
level1_l8_no256 element
level3_l8_no256 element
level5_l8_no256 element
level7_l8_no256 element
level9_l8_no256 element
level11_l8_no256 element
level13_l8_no256 element
level15_l8_no256 element
level1_l8_q1024 element
level3_l8_q1024 element
level5_l8_q1024 element
level7_l8_q1024 element
level9_l8_q1024 element
level11_l8_q1024 element
level13_l8_q1024 element
level15_l8_q1024 element
lane_prior lane_tasks
lane_prior_q1024 lane_tasks
lane_prior_l8 lane_tasks
lane_prior_l8_q1024 lane_tasks
level1_prior element
level3_prior element
level5_prior element
level7_prior element
level1_prior_q1024 element
level3_prior_q1024 element
level5_prior_q1024 element
level7_prior_q1024 element
level1_prior_l8 element
level3_prior_l8 element
level5_prior_l8 element
level7_prior_l8 element
level9_prior_l8 element
level11_prior_l8 element
level13_prior_l8 element
level15_prior_l8 element
level1_prior_l8_q1024 element
level3_prior_l8_q1024 element
level5_prior_l8_q1024 element
level7_prior_l8_q1024 element
level9_prior_l8_q1024 element
level11_prior_l8_q1024 element
level13_prior_l8_q1024 element
level15_prior_l8_q1024 element

[options]
mode prove

[engines]
abc scorr; pdr

[script]
lane: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=0
lane_no256: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=0 -G QAM1024=0
lane_q1024: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=1
lane_l8: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8
lane_l8_no256: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8
lane_l8_q1024: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8
level1: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=0 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=0 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=0 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=0 -G QAM1024=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level9_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=9 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level11_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=11 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level13_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=13 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level15_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=15 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level9_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=9 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level11_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=11 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level13_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=13 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level15_l8_no256: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=15 -G QAM256=0 -G QAM1024=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level9_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=9 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level11_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=11 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level13_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=13 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level15_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=15 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
lane_prior: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_rank_sort.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=0 -G PRIOR_INPUT=1
lane_prior_q1024: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_rank_sort.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=1 -G PRIOR_INPUT=1
lane_prior_l8: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_rank_sort.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1
lane_prior_l8_q1024: read_slang -D FORMAL --top anp_search_lane_miter --blackboxed-module anp_fifo --blackboxed-module anp_level_pe --blackboxed-module anp_survivor_sorter anp_pkg.sv anp_fifo.sv anp_level_cancel.sv anp_level_pe.sv anp_batcher_merge.sv anp_feedback_merge.sv anp_rank_sort.sv anp_survivor_sorter.sv anp_search_lane.sv anp_search_lane_mutant.sv anp_search_lane_miter.sv -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1
level1_prior: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=0 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_prior: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=0 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_prior: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=0 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_prior: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=0 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_prior_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_prior_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_prior_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_prior_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level9_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=9 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level11_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=11 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level13_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=13 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level15_prior_l8: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=15 -G QAM256=1 -G QAM1024=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level1_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=1 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level3_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=3 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level5_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=5 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level7_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=7 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level9_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=9 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level11_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=11 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level13_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=13 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
level15_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_rows_miter -G LEVEL=15 -G QAM256=1 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_rows_miter.sv
lane_tasks: prep -top anp_search_lane_miter
lane_tasks: cutpoint -blackbox
element: prep -top anp_level_pe_rows_miter
element: flatten
element: memory_map
zinit -all
element: opt

[files]
rtl/anp_pkg.sv
rtl/common/anp_fifo.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
rtl/search/anp_batcher_merge.sv
rtl/search/anp_feedback_merge.sv
rtl/search/anp_rank_sort.sv
rtl/search/anp_survivor_sorter.sv
rtl/search/anp_search_lane.sv
build/mutants_equiv/m50/mutant/anp_search_lane_mutant.sv
dv/mutants/equiv/m50/anp_search_lane_miter.sv
dv/mutants/equiv/m50/anp_level_pe_rows_miter.sv
