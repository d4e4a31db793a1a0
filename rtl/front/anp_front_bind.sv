bind anp_chan_ingest anp_chan_ingest_chk #(.LAYERS_MAX(LAYERS_MAX)) u_chan_ingest_chk (.*);

bind anp_matrix_store anp_matrix_store_chk #(
    .GROUPS_PER_BANK(GROUPS_PER_BANK),
    .QAM1024        (QAM1024),
    .PRIOR_INPUT    (PRIOR_INPUT),
    .LAYERS_MAX     (LAYERS_MAX)
) u_matrix_store_chk (.*);

bind anp_rotate anp_rotate_chk #(
    .NUM_LANES  (NUM_LANES),
    .QAM1024    (QAM1024),
    .LAYERS_MAX (LAYERS_MAX),
    .PRIOR_INPUT(PRIOR_INPUT),
    .LLR_W      (LLR_W)
) u_rotate_chk (.*);
