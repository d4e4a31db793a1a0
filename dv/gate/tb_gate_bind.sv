bind tb_top tb_gate_x_chk #(
    .USER_W(anp_pkg::OUT_USER_W)
) u_gate_x_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_chan_tready(s_chan_tready),
    .s_samp_tready(s_samp_tready),
    .s_prior_tready(s_prior_tready),
    .m_out_tvalid(m_out_tvalid),
    .m_out_tlast(m_out_tlast),
    .m_out_tuser(m_out_tuser),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);
