bind anp_search_lane anp_search_lane_chk #(
    .KMAX       (KMAX),
    .QAM1024    (QAM1024),
    .LAYERS_MAX (LAYERS_MAX),
    .PRIOR_INPUT(PRIOR_INPUT)
) u_search_lane_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .disp_lane_valid   (disp_lane_valid),
    .disp_lane_k       (disp_lane_vec.ctx.k),
    .disp_lane_vec     (disp_lane_vec),
    .disp_lane_prior   (disp_lane_prior),
    .lane_disp_ready   (lane_disp_ready),
    .lane_disp_empty   (lane_disp_empty),
    .lane_llr_valid    (lane_llr_valid),
    .lane_llr_first    (lane_llr_first),
    .lane_llr_last     (lane_llr_last),
    .level_valid       (level_valid),
    .level_first       (level_first),
    .level_last        (level_last),
    .level_parent      (level_parent),
    .boundary_overflow (boundary_overflow),
    .boundary_underflow(boundary_underflow)
);
