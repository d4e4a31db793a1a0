bind anp_chan_ingest_frame anp_chan_ingest_frame_chk u_chan_ingest_frame_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .port_frame_valid      (port_frame_valid),
    .frame_regs_job_start  (frame_regs_job_start),
    .ingest_frame_job_start(ingest_frame_job_start),
    .ingest_frame_slot     (ingest_frame_slot),
    .queue_pop_valid       (queue_pop_valid),
    .queue_count           (queue_count),
    .queue_slot            (queue_head.slot)
);
