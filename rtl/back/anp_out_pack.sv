module anp_out_pack
  import anp_pkg::*;
#(
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    // reserved slots arrive as zero, so only the bound checker reads this
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX),
    localparam int unsigned OUT_DATA_W = SOFT_OUTPUT ? OUT_BITS * LLR_W + OUT_BITS : OUT_BITS,
    localparam int unsigned CLIP_STAT_W = stat_cnt_width(LAYERS_MAX)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                disp_pack_valid,
    output logic                                pack_disp_ready,
    input  result_t                             disp_pack_res,
    input  logic    [  OUT_BITS-1:0][LLR_W-1:0] disp_pack_llr,
    output logic    [OUT_DATA_W-1:0]            m_out_tdata,
    output logic    [OUT_USER_W-1:0]            m_out_tuser,
    output logic                                m_out_tlast,
    output logic                                m_out_tvalid,
    input  logic                                m_out_tready,
    output logic                                pack_regs_stat_valid,
    output logic    [  JOB_ID_W-1:0]            pack_regs_stat_job_id,
    output logic    [STAT_CNT_W_MAX-1:0]        pack_regs_stat_clip,
    output logic    [STAT_CNT_W-1:0]            pack_regs_stat_sat
);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  localparam int unsigned CLIP_BITS = clip_count_width(LAYERS_MAX);
  localparam int unsigned USER_JOB = 0;
  localparam int unsigned USER_SAT = 8;
  localparam int unsigned USER_CLIPPED = 9;
  localparam int unsigned USER_PAD = 10;

  typedef struct packed {
    logic last;
    logic [OUT_USER_W-1:0] user;
    logic [OUT_DATA_W-1:0] data;
  } beat_t;

  localparam int unsigned BEAT_W = $bits(beat_t);

  logic  [  OUT_DATA_W-1:0] beat_data;
  beat_t                    result_beat;
  beat_t                    out_beat;
  logic                     out_valid;
  logic  [   CLIP_BITS-1:0] out_clip_count;
  logic                     out_take;

  // beat layout
  always_comb begin
    result_beat = '0;
    result_beat.last = disp_pack_res.last;
    result_beat.user[USER_JOB+:JOB_ID_W] = disp_pack_res.job_id;
    result_beat.user[USER_SAT] = disp_pack_res.ped_sat;
    result_beat.user[USER_CLIPPED] = SOFT_OUTPUT && (disp_pack_res.clip_count[CLIP_BITS-1:0] != '0);
    result_beat.user[USER_PAD] = disp_pack_res.pad;
    result_beat.data = beat_data;
  end

  if (SOFT_OUTPUT) begin : g_soft_data
    always_comb begin
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        beat_data[slot*LLR_W+:LLR_W] = disp_pack_llr[slot];
      end
      beat_data[OUT_BITS*LLR_W+:OUT_BITS] = disp_pack_res.hard[OUT_BITS-1:0];
    end
  end else begin : g_hard_data
    // a hard build carries no llrs
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_llr;
    assign unused_llr = ^disp_pack_llr;
    /* verilator lint_on UNUSEDSIGNAL */

    assign beat_data  = disp_pack_res.hard[OUT_BITS-1:0];
  end

  if (OUT_BITS < NUM_BITS_MAX) begin : g_narrow
    // hard bits past the build's slots arrive as zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_hard;
    assign unused_hard = ^disp_pack_res.hard[NUM_BITS_MAX-1:OUT_BITS];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // output register, the clip count rides beside the beat for the statistics
  if (SOFT_OUTPUT) begin : g_soft
    logic [BEAT_W+CLIP_BITS-1:0] skid_out;

    anp_skid #(
        .WIDTH(BEAT_W + CLIP_BITS)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (disp_pack_valid),
        .in_ready (pack_disp_ready),
        .in_data  ({result_beat, disp_pack_res.clip_count[CLIP_BITS-1:0]}),
        .out_valid(out_valid),
        .out_ready(m_out_tready),
        .out_data (skid_out)
    );

    assign out_beat       = skid_out[CLIP_BITS+:BEAT_W];
    assign out_clip_count = skid_out[CLIP_BITS-1:0];
  end else begin : g_hard
    // clip counts are zero in a hard-only build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_soft;
    assign unused_soft = ^disp_pack_res.clip_count;
    /* verilator lint_on UNUSEDSIGNAL */

    anp_skid #(
        .WIDTH(BEAT_W)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (disp_pack_valid),
        .in_ready (pack_disp_ready),
        .in_data  (result_beat),
        .out_valid(out_valid),
        .out_ready(m_out_tready),
        .out_data (out_beat)
    );

    assign out_clip_count = '0;
  end

  assign m_out_tvalid = out_valid;
  assign m_out_tdata  = out_beat.data;
  // the data flops have no reset, so the framing outputs are gated to stay known after reset
  assign m_out_tuser  = out_valid ? out_beat.user : '0;
  assign m_out_tlast  = out_valid && out_beat.last;
  assign out_take     = out_valid && m_out_tready;

  // per-job statistics
  logic [CLIP_STAT_W-1:0] clip_total_q;
  logic [ STAT_CNT_W-1:0] sat_total_q;
  logic [  CLIP_STAT_W:0] clip_sum;
  logic [   STAT_CNT_W:0] sat_sum;
  logic [CLIP_STAT_W-1:0] clip_total;
  logic [ STAT_CNT_W-1:0] sat_total;
  logic                   beat_counted;

  assign beat_counted = !out_beat.user[USER_PAD];
  assign clip_sum = {1'b0, clip_total_q} + (CLIP_STAT_W + 1)'(beat_counted ? out_clip_count : '0);
  assign sat_sum = {1'b0, sat_total_q} + (STAT_CNT_W + 1)'(beat_counted && out_beat.user[USER_SAT]);
  assign sat_total = sat_sum[STAT_CNT_W] ? '1 : sat_sum[STAT_CNT_W-1:0];

  // the clip total is held at zero in a hard build, so its counters drop out
  assign clip_total = SOFT_OUTPUT ? (clip_sum[CLIP_STAT_W] ? '1 : clip_sum[CLIP_STAT_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_total_q <= '0;
      sat_total_q  <= '0;
    end else if (out_take) begin
      clip_total_q <= out_beat.last ? '0 : clip_total;
      sat_total_q  <= out_beat.last ? '0 : sat_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_regs_stat_valid <= 1'b0;
    end else begin
      pack_regs_stat_valid <= out_take && out_beat.last;
    end
  end

  logic [CLIP_STAT_W-1:0] stat_clip_q;

  always_ff @(posedge clk) begin
    if (out_take && out_beat.last) begin
      pack_regs_stat_job_id <= out_beat.user[USER_JOB+:JOB_ID_W];
      stat_clip_q           <= clip_total;
      pack_regs_stat_sat    <= sat_total;
    end
  end

  // the port has the 8-layer width, and its top bits are zero in a 4-layer build
  assign pack_regs_stat_clip = STAT_CNT_W_MAX'(stat_clip_q);

endmodule
