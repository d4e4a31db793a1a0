[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 72

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D UNBOUNDED_SET --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_sp.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
~prove: read_slang -D FORMAL --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_sp.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
prep -top anp_config_formal

[files]
rtl/anp_pkg.sv
rtl/common/anp_skid.sv
rtl/common/anp_fifo.sv
rtl/common/anp_ram_sp.sv
rtl/front/anp_chan_ingest.sv
rtl/front/anp_matrix_store.sv
rtl/front/anp_rotate_mult.sv
rtl/front/anp_rotate.sv
dv/formal/config/anp_config_formal.sv
