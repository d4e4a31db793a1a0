bind anp_llr_gen anp_llr_gen_chk #(
    .SOFT_OUTPUT(SOFT_OUTPUT),
    .QAM256     (QAM256),
    .QAM1024    (QAM1024),
    .LLR_W      (LLR_W),
    .LAYERS_MAX (LAYERS_MAX),
    .PRIOR_INPUT(PRIOR_INPUT)
) u_llr_gen_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_llr_valid   (lane_llr_valid),
    .lane_llr_first   (lane_llr_first),
    .lane_llr_last    (lane_llr_last),
    .lane_llr_entry   (lane_llr_entry),
    .lane_llr_ctx     (lane_llr_ctx),
    .llr_disp_valid   (llr_disp_valid),
    .llr_disp_res     (llr_disp_res),
    .llr_disp_llr     (llr_disp_llr),
    .llr_disp_code_pop(llr_disp_code_pop)
);

bind anp_dispatch anp_dispatch_chk #(
    .NUM_LANES        (NUM_LANES),
    .QAM1024          (QAM1024),
    .LLR_W            (LLR_W),
    .LAYERS_MAX       (LAYERS_MAX),
    .QAM256           (QAM256),
    .PRIOR_INPUT      (PRIOR_INPUT),
    .RESULT_FIFO_DEPTH(RESULT_FIFO_DEPTH)
) u_dispatch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rot_disp_valid   (rot_disp_valid),
    .disp_rot_ready   (disp_rot_ready),
    .rot_disp_vec     (rot_disp_vec),
    .rot_disp_prior   (rot_disp_prior),
    .rot_disp_code    (rot_disp_code),
    .disp_lane_valid  (disp_lane_valid),
    .disp_lane_vec    (disp_lane_vec),
    .disp_lane_prior  (disp_lane_prior),
    .lane_disp_ready  (lane_disp_ready),
    .lane_disp_empty  (lane_disp_empty),
    .llr_disp_valid   (llr_disp_valid),
    .llr_disp_code_pop(llr_disp_code_pop),
    .disp_llr_code    (disp_llr_code),
    .disp_pack_valid  (disp_pack_valid),
    .pack_disp_ready  (pack_disp_ready),
    .disp_pack_res    (disp_pack_res),
    .disp_pack_llr    (disp_pack_llr),
    .credit_q         (credit_q),
    .stored_q         (stored_q),
    .lane_release     (lane_release)
);

bind anp_out_pack anp_out_pack_chk #(
    .SOFT_OUTPUT(SOFT_OUTPUT),
    .QAM256     (QAM256),
    .QAM1024    (QAM1024),
    .LLR_W      (LLR_W),
    .LAYERS_MAX (LAYERS_MAX)
) u_out_pack_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .disp_pack_valid      (disp_pack_valid),
    .pack_disp_ready      (pack_disp_ready),
    .disp_pack_res        (disp_pack_res),
    .disp_pack_llr        (disp_pack_llr),
    .m_out_tdata          (m_out_tdata),
    .m_out_tuser          (m_out_tuser),
    .m_out_tlast          (m_out_tlast),
    .m_out_tvalid         (m_out_tvalid),
    .m_out_tready         (m_out_tready),
    .pack_regs_stat_valid (pack_regs_stat_valid),
    .pack_regs_stat_job_id(pack_regs_stat_job_id)
);
