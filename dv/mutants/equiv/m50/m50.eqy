# the bits below a level's offset hold the rows and cores of earlier layers,
# which the FIFO does not carry. Of them the level reads only z and r_off of
# its own layer at an imaginary level, where the element has no use for them,
# so after flattening the filled bits drive nothing and both designs match.
# This run had not finished reading the designs after 23 minutes, so the row
# is open.

[gold]
read_slang rtl/anp_pkg.sv rtl/common/anp_fifo.sv rtl/search/anp_batcher_merge.sv rtl/search/anp_feedback_merge.sv rtl/search/anp_survivor_sorter.sv rtl/search/anp_level_cancel.sv rtl/search/anp_level_pe.sv rtl/search/anp_search_lane.sv --top anp_search_lane -G QAM1024=1
prep -top anp_search_lane
flatten
memory_map
opt_clean

[gate]
read_slang build/mutants_equiv/m50/tree/rtl/anp_pkg.sv build/mutants_equiv/m50/tree/rtl/common/anp_fifo.sv build/mutants_equiv/m50/tree/rtl/search/anp_batcher_merge.sv build/mutants_equiv/m50/tree/rtl/search/anp_feedback_merge.sv build/mutants_equiv/m50/tree/rtl/search/anp_survivor_sorter.sv build/mutants_equiv/m50/tree/rtl/search/anp_level_cancel.sv build/mutants_equiv/m50/tree/rtl/search/anp_level_pe.sv build/mutants_equiv/m50/tree/rtl/search/anp_search_lane.sv --top anp_search_lane -G QAM1024=1
prep -top anp_search_lane
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
