# the synchronized reset reaches the registers of every unit through a tree
# that the top-level layout builds, and its release is timed there, as a
# unit's rst_n is in syn/anp.sdc
set_false_path -through [get_nets -hierarchical *rst_sync_n]
