bind anp_chan_ingest_frame anp_chan_ingest_frame_chk #(
    .LAYERS_MAX(LAYERS_MAX)
) u_chan_ingest_frame_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .port_frame_valid    (port_frame_valid),
    .port_frame_last     (port_frame_last),
    .frame_regs_job_start(frame_regs_job_start),
    .frame_ingest_mark   (frame_ingest_mark),
    .job_open_q          (job_open_q),
    .drop_q              (drop_q),
    .beat_q              (beat_q)
);
