[tasks]
prove
prove_read
prove_fill
bmc
cover

[options]
prove: mode prove
prove_read: mode prove
prove_fill: mode prove
prove_fill: depth 4
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 72

[engines]
prove: abc pdr
prove_read: abc orpos; pdr
prove_fill: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 -G PROOF=1 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_pkg.sv anp_ram_sp.sv anp_chan_ingest_frame.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
prove_read: read_slang -D FORMAL --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 -G PROOF=2 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_pkg.sv anp_ram_sp.sv anp_chan_ingest_frame.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
prove_fill: read_slang -D FORMAL --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 -G PROOF=3 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_pkg.sv anp_ram_sp.sv anp_chan_ingest_frame.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
bmc: read_slang -D FORMAL --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 -G PROOF=0 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_pkg.sv anp_ram_sp.sv anp_chan_ingest_frame.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
cover: read_slang -D FORMAL --top anp_config_formal -G GROUPS_PER_BANK=2 -G GSIZE_LIMIT=2 -G SYMBOLS_LIMIT=2 -G PROOF=0 anp_pkg.sv anp_skid.sv anp_fifo.sv anp_ram_pkg.sv anp_ram_sp.sv anp_chan_ingest_frame.sv anp_chan_ingest.sv anp_matrix_store.sv anp_rotate_mult.sv anp_rotate.sv anp_config_formal.sv
prep -top anp_config_formal

[files]
rtl/anp_pkg.sv
rtl/common/anp_skid.sv
rtl/common/anp_fifo.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_sp.sv
rtl/front/anp_chan_ingest_frame.sv
rtl/front/anp_chan_ingest.sv
rtl/front/anp_matrix_store.sv
rtl/front/anp_rotate_mult.sv
rtl/front/anp_rotate.sv
dv/formal/config/anp_config_formal.sv
