bind anp_qr anp_qr_chk #(
    .QAM1024    (QAM1024),
    .PRIOR_INPUT(PRIOR_INPUT),
    .LAYERS_MAX (LAYERS_MAX)
) u_qr_chk (.*);

bind anp_qr_step anp_qr_step_chk #(
    .QAM1024   (QAM1024),
    .LAYERS_MAX(LAYERS_MAX)
) u_qr_step_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .group_first     (group_first),
    .p1_active_q     (p1_active_q),
    .p2_read_active_q(p2_read_active_q),
    .q_valid_q       (q_valid_q),
    .p2_mul_active_q (p2_mul_active_q),
    .prod_valid_q    (prod_valid_q),
    .prod_pass2_q    (prod_pass2_q),
    .prod_last_q     (prod_last_q),
    .diag_valid_q    (diag_valid_q),
    .t_re            (t_re),
    .t_im            (t_im),
    .own_r_layer     (own_q.r_layer)
);
