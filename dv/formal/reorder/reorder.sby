[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top anp_reorder_formal -G NUM_LANES=2 -G DEPTH=2 -G LANE_LATENCY=3 -G READY_GAP=2 anp_pkg.sv anp_fifo.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_dispatch.sv anp_reorder_formal.sv
prep -top anp_reorder_formal

[files]
rtl/anp_pkg.sv
rtl/common/anp_fifo.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_1r1w.sv
rtl/back/anp_dispatch.sv
dv/formal/reorder/anp_reorder_formal.sv
