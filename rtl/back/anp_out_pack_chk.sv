module anp_out_pack_chk
  import anp_pkg::*;
#(
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX),
    localparam int unsigned OUT_DATA_W = SOFT_OUTPUT ? OUT_BITS * LLR_W + OUT_BITS : OUT_BITS
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                disp_pack_valid,
    input logic                                pack_disp_ready,
    input result_t                             disp_pack_res,
    input logic    [  OUT_BITS-1:0][LLR_W-1:0] disp_pack_llr,
    input logic    [OUT_DATA_W-1:0]            m_out_tdata,
    input logic    [OUT_USER_W-1:0]            m_out_tuser,
    input logic                                m_out_tlast,
    input logic                                m_out_tvalid,
    input logic                                m_out_tready,
    input logic                                pack_regs_stat_valid,
    input logic    [  JOB_ID_W-1:0]            pack_regs_stat_job_id
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam logic [NUM_BITS_MAX-1:0] SLOT_MASK = slot_mask(QAM256, QAM1024, LAYERS_MAX);
  localparam int unsigned CLIP_BITS = clip_count_width(LAYERS_MAX);
  localparam int unsigned HARD_LSB = SOFT_OUTPUT ? OUT_BITS * LLR_W : 0;

  logic [JOB_ID_W-1:0] last_job_q;

  always_ff @(posedge clk) begin
    if (m_out_tvalid && m_out_tready && m_out_tlast) begin
      last_job_q <= m_out_tuser[JOB_ID_W-1:0];
    end
  end

  // handshakes
  a_in_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      disp_pack_valid && !pack_disp_ready |=> disp_pack_valid && $stable(
      disp_pack_res
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      m_out_tvalid && !m_out_tready |=>
      m_out_tvalid && $stable(
      m_out_tdata
  ) && $stable(
      m_out_tuser
  ) && $stable(
      m_out_tlast
  ));

  a_reset_idle :
  assert property (@(posedge clk) !chk_rst_n |-> !m_out_tvalid && !pack_regs_stat_valid);

  a_idle_framing_zero :
  assert property (@(posedge clk) !m_out_tvalid |-> !m_out_tlast && m_out_tuser == '0);

  // beat content
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      m_out_tvalid |-> m_out_tuser[OUT_USER_W-1:11] == '0);

  a_pad_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      m_out_tvalid && m_out_tuser[10] |-> m_out_tdata == '0 && !m_out_tuser[9] && !m_out_tuser[8]);

  // the packer passes reserved slots through, so the dispatcher must give them as zero
  for (genvar slot = 0; slot < OUT_BITS; slot++) begin : g_reserved
    if (!SLOT_MASK[slot]) begin : g_slot
      a_reserved_in :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          disp_pack_valid |-> !disp_pack_res.hard[slot] && disp_pack_llr[slot] == '0);

      a_reserved_slot :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          m_out_tvalid |-> !m_out_tdata[HARD_LSB+slot]);

      if (SOFT_OUTPUT) begin : g_llr
        a_reserved_llr :
        assert property (@(posedge clk) disable iff (!chk_rst_n)
            m_out_tvalid |-> m_out_tdata[slot*LLR_W+:LLR_W] == '0);
      end
    end
  end

  if (OUT_BITS < NUM_BITS_MAX) begin : g_narrow
    a_hard_above_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_pack_valid |-> disp_pack_res.hard[NUM_BITS_MAX-1:OUT_BITS] == '0);
  end

  a_clip_count_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      disp_pack_valid |-> disp_pack_res.clip_count <= CLIP_COUNT_W'(OUT_BITS));

  if (CLIP_BITS < CLIP_COUNT_W) begin : g_clip_narrow
    a_clip_count_top_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_pack_valid |-> disp_pack_res.clip_count[CLIP_COUNT_W-1:CLIP_BITS] == '0);
  end

  a_hard_unclipped :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      m_out_tvalid && !SOFT_OUTPUT |-> !m_out_tuser[9]);

  // statistics follow each job's last beat
  a_stat_pulse :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      m_out_tvalid && m_out_tready && m_out_tlast |=> pack_regs_stat_valid);

  a_stat_cause :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pack_regs_stat_valid |-> $past(
      m_out_tvalid && m_out_tready && m_out_tlast
  ) && pack_regs_stat_job_id == last_job_q);

  c_held :
  cover property (@(posedge clk) disable iff (!chk_rst_n) m_out_tvalid && !m_out_tready);

endmodule
