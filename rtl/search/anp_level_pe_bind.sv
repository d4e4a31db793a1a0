bind anp_level_pe anp_level_pe_chk #(
    .LEVEL      (LEVEL),
    .CHILDREN   (CHILDREN),
    .LATENCY    (LATENCY),
    .QAM256     (QAM256),
    .QAM1024    (QAM1024),
    .LAYERS_MAX (LAYERS_MAX),
    .PRIOR_INPUT(PRIOR_INPUT)
) u_level_pe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_pe_valid (lane_pe_valid),
    .lane_pe_first (lane_pe_first),
    .lane_pe_ctx   (lane_pe_ctx),
    .lane_pe_parent(lane_pe_parent),
    .pe_sort_valid (pe_sort_valid),
    .pe_sort_first (pe_sort_first),
    .pe_sort_last  (pe_sort_last),
    .pe_sort_k     (pe_sort_k),
    .pe_sort_block (pe_sort_block)
);
