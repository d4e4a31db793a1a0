bind anp_regs anp_regs_chk #(
    .QAM1024     (QAM1024),
    .LAYERS_MAX  (LAYERS_MAX),
    .IRQ_W       (IRQ_W),
    .COMMIT_ERR_W(COMMIT_ERR_W)
) u_regs_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .enable_q             (enable_q),
    .configured_q         (configured_q),
    .armed_q              (armed_q),
    .shadow_layers        (shadow_q.layers),
    .shadow_modulation    (shadow_q.modulation),
    .shadow_q1024         (shadow_q.q1024),
    .shadow_noise_exp     (shadow_q.noise_exp),
    .pending_q            (pending_q),
    .active_q             (active_q),
    .commit_request       (commit_request),
    .commit_accept        (commit_accept),
    .commit_refuse        (commit_refuse),
    .commit_err_q         (commit_err_q),
    .ingest_regs_job_start(ingest_regs_job_start),
    .regs_ingest_job_id   (regs_ingest_job_id),
    .regs_ingest_cfg      (regs_ingest_cfg),
    .regs_ingest_enable   (regs_ingest_enable),
    .regs_rot_enable      (regs_rot_enable),
    .irq_status_q         (irq_status_q),
    .irq_enable_q         (irq_enable_q),
    .irq                  (irq)
);

bind anp_regs_stats anp_regs_stats_chk #(
    .DEPTH     (DEPTH),
    .JOB_ID_W  (JOB_ID_W),
    .CLIP_CNT_W(CLIP_CNT_W),
    .STAT_CNT_W(STAT_CNT_W)
) u_regs_stats_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pack_stats_valid  (pack_stats_valid),
    .apb_stats_pop     (apb_stats_pop),
    .push              (push),
    .pop               (pop),
    .stats_apb_valid   (stats_apb_valid),
    .stats_apb_job_id  (stats_apb_job_id),
    .stats_apb_clip    (stats_apb_clip),
    .stats_apb_sat     (stats_apb_sat),
    .stats_irq_overflow(stats_irq_overflow),
    .count_q           (count_q)
);
