module anp_top
  import anp_pkg::*;
#(
    parameter int unsigned NUM_LANES = NUM_LANES_DEF,
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned KMAX = KMAX_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned GROUPS_PER_BANK = GROUPS_PER_BANK_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX),
    localparam int unsigned OUT_DATA_W = SOFT_OUTPUT ? OUT_BITS * LLR_W + OUT_BITS : OUT_BITS,
    localparam int unsigned PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W)
) (
    input logic clk,
    input logic rst_n,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input  logic [CHAN_DATA_W-1:0] s_chan_tdata,
    input  logic [CHAN_USER_W-1:0] s_chan_tuser,
    input  logic                   s_chan_tlast,
    input  logic                   s_chan_tvalid,
    output logic                   s_chan_tready,

    input  logic [SAMP_DATA_W-1:0] s_samp_tdata,
    input  logic [SAMP_USER_W-1:0] s_samp_tuser,
    input  logic                   s_samp_tlast,
    input  logic                   s_samp_tvalid,
    output logic                   s_samp_tready,

    input  logic [PRIOR_DATA_W-1:0] s_prior_tdata,
    input  logic [ SAMP_USER_W-1:0] s_prior_tuser,
    input  logic                    s_prior_tlast,
    input  logic                    s_prior_tvalid,
    output logic                    s_prior_tready,

    output logic [OUT_DATA_W-1:0] m_out_tdata,
    output logic [OUT_USER_W-1:0] m_out_tuser,
    output logic                  m_out_tlast,
    output logic                  m_out_tvalid,
    input  logic                  m_out_tready,

    output logic irq
);

  logic rst_sync_n;

  // build check
  if (QAM1024 && !QAM256) begin : g_build_check
    $error("QAM1024 needs QAM256");
  end

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  if (PRIOR_INPUT && !SOFT_OUTPUT) begin : g_prior_check
    $error("PRIOR_INPUT needs SOFT_OUTPUT");
  end

  // input stages
  typedef struct packed {
    chan_mark_t mark;
    cfg_t cfg;
    logic [JOB_ID_W-1:0] job_id;
    logic [SLOT_W-1:0] slot;
    logic [NOISE_W-1:0] noise;
    logic [CHAN_DATA_W-1:0] data;
  } chan_beat_t;

  typedef struct packed {
    logic last;
    logic [SAMP_USER_W-1:0] user;
    logic [SAMP_DATA_W-1:0] data;
  } samp_beat_t;

  typedef struct packed {
    logic last;
    logic [SAMP_USER_W-1:0] user;
    logic [PRIOR_DATA_W-1:0] data;
  } prior_beat_t;

  chan_beat_t chan_stage_beat;
  chan_beat_t chan_ingest_beat;
  logic chan_ingest_valid;
  logic ingest_chan_ready;
  logic ingest_chan_enable;
  samp_beat_t samp_stage_beat;
  samp_beat_t samp_rot_beat;
  logic samp_rot_valid;
  logic samp_rot_behind;
  // only the sample stage's second beat is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic chan_stage_behind;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rot_samp_ready;
  logic rot_samp_enable;
  prior_beat_t prior_rot_beat;
  logic prior_rot_valid;
  // the stage that reads them exists only in the prior build
  /* verilator lint_off UNUSEDSIGNAL */
  logic rot_prior_ready;
  logic rot_prior_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // job control
  logic regs_ingest_enable;
  logic regs_rot_enable;
  logic chan_frame_valid;
  cfg_t regs_frame_cfg;
  logic [JOB_ID_W-1:0] regs_frame_job_id;
  logic frame_regs_job_start;
  logic [SLOT_W-1:0] frame_regs_slot;
  chan_mark_t frame_ingest_mark;
  logic ingest_regs_frame_err;
  logic rot_regs_frame_err;
  logic rot_regs_job_skip;
  logic rot_regs_prior_err;
  logic pack_regs_stat_valid;
  logic [JOB_ID_W-1:0] pack_regs_stat_job_id;
  logic [STAT_CNT_W_MAX-1:0] pack_regs_stat_clip;
  logic [STAT_CNT_W-1:0] pack_regs_stat_sat;

  // bank hand-over
  bank_state_e [NUM_BANKS-1:0] store_bank_state;
  desc_t [NUM_BANKS-1:0] store_bank_desc;
  logic [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count;
  logic ingest_store_start;
  logic ingest_store_start_bank;
  desc_t ingest_store_desc;
  logic ingest_store_close;
  logic ingest_store_close_bank;
  logic [GCOUNT_W-1:0] ingest_store_groups;

  // ingest to qr
  logic ingest_qr_valid;
  logic qr_ingest_ready;
  cplx16_t ingest_qr_data;
  logic [$clog2(NUM_ANT * NUM_LAYERS_MAX)-1:0] ingest_qr_beat;
  logic [NOISE_W-1:0] ingest_qr_noise;
  mtag_t ingest_qr_tag;

  // qr to store
  logic qr_store_valid;
  logic qr_store_bank;
  logic [GROUP_W-1:0] qr_store_group;
  grp_entry_t qr_store_entry;

  // rotation and store
  logic rot_store_rd_valid;
  logic rot_store_rd_bank;
  logic [GROUP_W-1:0] rot_store_rd_group;
  grp_entry_t store_rot_rd_entry;
  logic rot_store_start;
  logic rot_store_start_bank;
  logic rot_store_free;
  logic rot_store_free_bank;

  // rotation to dispatch
  logic rot_disp_valid;
  logic disp_rot_ready;
  vec_t rot_disp_vec;
  dprior_t rot_disp_prior;
  pcode_t rot_disp_code;

  // lanes
  logic [NUM_LANES-1:0] disp_lane_valid;
  vec_t disp_lane_vec;
  dprior_t disp_lane_prior;
  pcode_t [NUM_LANES-1:0] disp_llr_code;
  logic [NUM_LANES-1:0] llr_disp_code_pop;
  logic [NUM_LANES-1:0] lane_disp_ready;
  logic [NUM_LANES-1:0] lane_disp_empty;
  logic [NUM_LANES-1:0] lane_llr_valid;
  logic [NUM_LANES-1:0] lane_llr_first;
  logic [NUM_LANES-1:0] lane_llr_last;
  final_t [NUM_LANES-1:0][1:0] lane_llr_entry;
  lctx_t [NUM_LANES-1:0] lane_llr_ctx;
  logic [NUM_LANES-1:0] llr_disp_valid;
  result_t [NUM_LANES-1:0] llr_disp_res;
  logic [NUM_LANES-1:0][OUT_BITS-1:0][LLR_W-1:0] llr_disp_llr;

  // reorder to packer
  logic disp_pack_valid;
  logic pack_disp_ready;
  result_t disp_pack_res;
  logic [OUT_BITS-1:0][LLR_W-1:0] disp_pack_llr;

  anp_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  anp_regs #(
      .NUM_LANES      (NUM_LANES),
      .SOFT_OUTPUT    (SOFT_OUTPUT),
      .QAM256         (QAM256),
      .QAM1024        (QAM1024),
      .KMAX           (KMAX),
      .LLR_W          (LLR_W),
      .GROUPS_PER_BANK(GROUPS_PER_BANK),
      .LAYERS_MAX     (LAYERS_MAX),
      .PRIOR_INPUT    (PRIOR_INPUT)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .regs_ingest_enable   (regs_ingest_enable),
      .regs_rot_enable      (regs_rot_enable),
      .regs_ingest_cfg      (regs_frame_cfg),
      .regs_ingest_job_id   (regs_frame_job_id),
      .ingest_regs_job_start(frame_regs_job_start),
      .ingest_regs_slot     (frame_regs_slot),
      .ingest_regs_frame_err(ingest_regs_frame_err),
      .rot_regs_frame_err   (rot_regs_frame_err),
      .rot_regs_job_skip    (rot_regs_job_skip),
      .rot_regs_prior_err   (rot_regs_prior_err),
      .pack_regs_stat_valid (pack_regs_stat_valid),
      .pack_regs_stat_job_id(pack_regs_stat_job_id),
      .pack_regs_stat_clip  (pack_regs_stat_clip),
      .pack_regs_stat_sat   (pack_regs_stat_sat),
      .store_regs_bank_state(store_bank_state),
      .irq                  (irq)
  );

  // jobs are framed as the port accepts each beat, and the decisions, with the
  // configuration and job id that a job start takes, wait beside the beat in the stage
  assign chan_frame_valid = s_chan_tvalid && s_chan_tready;

  anp_chan_ingest_frame #(
      .LAYERS_MAX(LAYERS_MAX)
  ) u_chan_ingest_frame (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .port_frame_valid      (chan_frame_valid),
      .port_frame_last_group (s_chan_tuser[NOISE_W]),
      .port_frame_slot       (s_chan_tuser[CHAN_USER_W-1-:SLOT_W]),
      .port_frame_last       (s_chan_tlast),
      .regs_frame_group_size (regs_frame_cfg.group_size),
      .regs_frame_subcarriers(regs_frame_cfg.subcarriers),
      .frame_regs_job_start  (frame_regs_job_start),
      .frame_regs_slot       (frame_regs_slot),
      .frame_ingest_mark     (frame_ingest_mark)
  );

  // two beats keep s_chan at full rate with a registered ready
  assign chan_stage_beat = '{
          mark: frame_ingest_mark,
          cfg: regs_frame_cfg,
          job_id: regs_frame_job_id,
          slot: s_chan_tuser[CHAN_USER_W-1-:SLOT_W],
          noise: s_chan_tuser[NOISE_W-1:0],
          data: s_chan_tdata
      };

  // the decisions and the register values follow the port until it accepts the beat
  anp_input_stage #(
      .WIDTH ($bits(chan_beat_t)),
      .DEPTH (2),
      .HELD_W(SLOT_W + NOISE_W + CHAN_DATA_W)
  ) u_chan_stage (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .enable    (ingest_chan_enable),
      .in_valid  (s_chan_tvalid),
      .in_ready  (s_chan_tready),
      .in_data   (chan_stage_beat),
      .out_valid (chan_ingest_valid),
      .out_ready (ingest_chan_ready),
      .out_data  (chan_ingest_beat),
      .out_behind(chan_stage_behind)
  );

  anp_chan_ingest #(
      .LAYERS_MAX(LAYERS_MAX)
  ) u_chan_ingest (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_chan_tdata           (chan_ingest_beat.data),
      .s_chan_noise           (chan_ingest_beat.noise),
      .s_chan_slot            (chan_ingest_beat.slot),
      .s_chan_tvalid          (chan_ingest_valid),
      .s_chan_tready          (ingest_chan_ready),
      .frame_ingest_mark      (chan_ingest_beat.mark),
      .frame_ingest_cfg       (chan_ingest_beat.cfg),
      .frame_ingest_job_id    (chan_ingest_beat.job_id),
      .regs_ingest_enable     (regs_ingest_enable),
      .ingest_chan_enable     (ingest_chan_enable),
      .ingest_regs_frame_err  (ingest_regs_frame_err),
      .store_bank_state       (store_bank_state),
      .ingest_store_start     (ingest_store_start),
      .ingest_store_start_bank(ingest_store_start_bank),
      .ingest_store_desc      (ingest_store_desc),
      .ingest_store_close     (ingest_store_close),
      .ingest_store_close_bank(ingest_store_close_bank),
      .ingest_store_groups    (ingest_store_groups),
      .ingest_qr_valid        (ingest_qr_valid),
      .qr_ingest_ready        (qr_ingest_ready),
      .ingest_qr_data         (ingest_qr_data),
      .ingest_qr_beat         (ingest_qr_beat),
      .ingest_qr_noise        (ingest_qr_noise),
      .ingest_qr_tag          (ingest_qr_tag)
  );

  anp_qr #(
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_qr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ingest_qr_valid(ingest_qr_valid),
      .qr_ingest_ready(qr_ingest_ready),
      .ingest_qr_data (ingest_qr_data),
      .ingest_qr_beat (ingest_qr_beat),
      .ingest_qr_noise(ingest_qr_noise),
      .ingest_qr_tag  (ingest_qr_tag),
      .store_qr_desc  (store_bank_desc),
      .qr_store_valid (qr_store_valid),
      .qr_store_bank  (qr_store_bank),
      .qr_store_group (qr_store_group),
      .qr_store_entry (qr_store_entry)
  );

  anp_matrix_store #(
      .QAM1024        (QAM1024),
      .GROUPS_PER_BANK(GROUPS_PER_BANK),
      .LAYERS_MAX     (LAYERS_MAX),
      .PRIOR_INPUT    (PRIOR_INPUT)
  ) u_matrix_store (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ingest_store_start     (ingest_store_start),
      .ingest_store_start_bank(ingest_store_start_bank),
      .ingest_store_desc      (ingest_store_desc),
      .ingest_store_close     (ingest_store_close),
      .ingest_store_close_bank(ingest_store_close_bank),
      .ingest_store_groups    (ingest_store_groups),
      .qr_store_valid         (qr_store_valid),
      .qr_store_bank          (qr_store_bank),
      .qr_store_group         (qr_store_group),
      .qr_store_entry         (qr_store_entry),
      .rot_store_rd_valid     (rot_store_rd_valid),
      .rot_store_rd_bank      (rot_store_rd_bank),
      .rot_store_rd_group     (rot_store_rd_group),
      .store_rot_rd_entry     (store_rot_rd_entry),
      .rot_store_start        (rot_store_start),
      .rot_store_start_bank   (rot_store_start_bank),
      .rot_store_free         (rot_store_free),
      .rot_store_free_bank    (rot_store_free_bank),
      .store_bank_state       (store_bank_state),
      .store_bank_desc        (store_bank_desc),
      .store_bank_count       (store_bank_count)
  );

  // The rotation unit takes at most one RE every 2 cycles, so one beat is enough, and a
  // second would only add waiting time when the search queue is full. A prior build keeps a
  // second beat, so that neither stream waits while the other's beat of the RE is on its way.
  assign samp_stage_beat = '{last: s_samp_tlast, user: s_samp_tuser, data: s_samp_tdata};

  anp_input_stage #(
      .WIDTH ($bits(samp_beat_t)),
      .DEPTH (PRIOR_INPUT ? 2 : 1),
      .SPACED(PRIOR_INPUT)
  ) u_samp_stage (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .enable    (rot_samp_enable),
      .in_valid  (s_samp_tvalid),
      .in_ready  (s_samp_tready),
      .in_data   (samp_stage_beat),
      .out_valid (samp_rot_valid),
      .out_ready (rot_samp_ready),
      .out_data  (samp_rot_beat),
      .out_behind(samp_rot_behind)
  );

  // priors of one RE a beat, two beats deep and one every 2 cycles like the prior build's
  // sample stage
  if (PRIOR_INPUT) begin : g_prior_stage
    prior_beat_t prior_stage_beat;
    /* verilator lint_off UNUSEDSIGNAL */
    logic prior_stage_behind;
    /* verilator lint_on UNUSEDSIGNAL */

    assign prior_stage_beat = '{last: s_prior_tlast, user: s_prior_tuser, data: s_prior_tdata};

    anp_input_stage #(
        .WIDTH ($bits(prior_beat_t)),
        .DEPTH (2),
        .SPACED(1'b1)
    ) u_prior_stage (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .enable    (rot_prior_enable),
        .in_valid  (s_prior_tvalid),
        .in_ready  (s_prior_tready),
        .in_data   (prior_stage_beat),
        .out_valid (prior_rot_valid),
        .out_ready (rot_prior_ready),
        .out_data  (prior_rot_beat),
        .out_behind(prior_stage_behind)
    );
  end else begin : g_no_prior_stage
    // the ports stay, unread, so that the build keeps one port list
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_prior;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_prior = ^{s_prior_tdata, s_prior_tuser, s_prior_tlast, s_prior_tvalid};
    assign s_prior_tready = 1'b0;
    assign prior_rot_valid = 1'b0;
    assign prior_rot_beat = '0;
  end

  anp_rotate #(
      .NUM_LANES  (NUM_LANES),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT),
      .LLR_W      (LLR_W)
  ) u_rotate (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_samp_tdata        (samp_rot_beat.data),
      .s_samp_tuser        (samp_rot_beat.user),
      .s_samp_tlast        (samp_rot_beat.last),
      .s_samp_tvalid       (samp_rot_valid),
      .s_samp_tready       (rot_samp_ready),
      .samp_rot_behind     (samp_rot_behind),
      .s_prior_tdata       (prior_rot_beat.data),
      .s_prior_tuser       (prior_rot_beat.user),
      .s_prior_tlast       (prior_rot_beat.last),
      .s_prior_tvalid      (prior_rot_valid),
      .s_prior_tready      (rot_prior_ready),
      .regs_rot_enable     (regs_rot_enable),
      .rot_samp_enable     (rot_samp_enable),
      .rot_prior_enable    (rot_prior_enable),
      .rot_regs_frame_err  (rot_regs_frame_err),
      .rot_regs_job_skip   (rot_regs_job_skip),
      .rot_regs_prior_err  (rot_regs_prior_err),
      .store_bank_state    (store_bank_state),
      .store_bank_desc     (store_bank_desc),
      .store_bank_count    (store_bank_count),
      .rot_store_rd_valid  (rot_store_rd_valid),
      .rot_store_rd_bank   (rot_store_rd_bank),
      .rot_store_rd_group  (rot_store_rd_group),
      .store_rot_rd_entry  (store_rot_rd_entry),
      .rot_store_start     (rot_store_start),
      .rot_store_start_bank(rot_store_start_bank),
      .rot_store_free      (rot_store_free),
      .rot_store_free_bank (rot_store_free_bank),
      .rot_disp_valid      (rot_disp_valid),
      .disp_rot_ready      (disp_rot_ready),
      .rot_disp_vec        (rot_disp_vec),
      .rot_disp_prior      (rot_disp_prior),
      .rot_disp_code       (rot_disp_code)
  );

  anp_dispatch #(
      .NUM_LANES  (NUM_LANES),
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LLR_W      (LLR_W),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dispatch (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .rot_disp_valid   (rot_disp_valid),
      .disp_rot_ready   (disp_rot_ready),
      .rot_disp_vec     (rot_disp_vec),
      .rot_disp_prior   (rot_disp_prior),
      .rot_disp_code    (rot_disp_code),
      .disp_lane_valid  (disp_lane_valid),
      .disp_lane_vec    (disp_lane_vec),
      .disp_lane_prior  (disp_lane_prior),
      .disp_llr_code    (disp_llr_code),
      .llr_disp_code_pop(llr_disp_code_pop),
      .lane_disp_ready  (lane_disp_ready),
      .lane_disp_empty  (lane_disp_empty),
      .llr_disp_valid   (llr_disp_valid),
      .llr_disp_res     (llr_disp_res),
      .llr_disp_llr     (llr_disp_llr),
      .disp_pack_valid  (disp_pack_valid),
      .pack_disp_ready  (pack_disp_ready),
      .disp_pack_res    (disp_pack_res),
      .disp_pack_llr    (disp_pack_llr)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    anp_search_lane #(
        .KMAX       (KMAX),
        .QAM256     (QAM256),
        .QAM1024    (QAM1024),
        .LAYERS_MAX (LAYERS_MAX),
        .PRIOR_INPUT(PRIOR_INPUT)
    ) u_search_lane (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .disp_lane_valid(disp_lane_valid[lane]),
        .disp_lane_vec  (disp_lane_vec),
        .disp_lane_prior(disp_lane_prior),
        .lane_disp_ready(lane_disp_ready[lane]),
        .lane_disp_empty(lane_disp_empty[lane]),
        .lane_llr_valid (lane_llr_valid[lane]),
        .lane_llr_first (lane_llr_first[lane]),
        .lane_llr_last  (lane_llr_last[lane]),
        .lane_llr_entry (lane_llr_entry[lane]),
        .lane_llr_ctx   (lane_llr_ctx[lane])
    );

    anp_llr_gen #(
        .SOFT_OUTPUT(SOFT_OUTPUT),
        .QAM256     (QAM256),
        .QAM1024    (QAM1024),
        .LLR_W      (LLR_W),
        .LAYERS_MAX (LAYERS_MAX),
        .PRIOR_INPUT(PRIOR_INPUT)
    ) u_llr_gen (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .lane_llr_valid   (lane_llr_valid[lane]),
        .lane_llr_first   (lane_llr_first[lane]),
        .lane_llr_last    (lane_llr_last[lane]),
        .lane_llr_entry   (lane_llr_entry[lane]),
        .lane_llr_ctx     (lane_llr_ctx[lane]),
        .disp_llr_code    (disp_llr_code[lane]),
        .llr_disp_code_pop(llr_disp_code_pop[lane]),
        .llr_disp_valid   (llr_disp_valid[lane]),
        .llr_disp_res     (llr_disp_res[lane]),
        .llr_disp_llr     (llr_disp_llr[lane])
    );
  end

  anp_out_pack #(
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LLR_W      (LLR_W),
      .LAYERS_MAX (LAYERS_MAX)
  ) u_out_pack (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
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
      .pack_regs_stat_job_id(pack_regs_stat_job_id),
      .pack_regs_stat_clip  (pack_regs_stat_clip),
      .pack_regs_stat_sat   (pack_regs_stat_sat)
  );

endmodule
