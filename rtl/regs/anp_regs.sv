module anp_regs
  import anp_pkg::*;
#(
    parameter int NUM_LANES       = NUM_LANES_DEF,
    parameter bit SOFT_OUTPUT     = SOFT_OUTPUT_DEF,
    parameter bit QAM256          = QAM256_DEF,
    parameter bit QAM1024         = QAM1024_DEF,
    parameter int LAYERS_MAX      = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT     = PRIOR_INPUT_DEF,
    parameter int KMAX            = KMAX_DEF,
    parameter int LLR_W           = LLR_W_DEF,
    parameter int GROUPS_PER_BANK = GROUPS_PER_BANK_DEF
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic        [    APB_ADDR_W-1:0] paddr,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic        [    APB_DATA_W-1:0] pwdata,
    input  logic        [  APB_DATA_W/8-1:0] pstrb,
    output logic        [    APB_DATA_W-1:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    output logic                             regs_ingest_enable,
    output logic                             regs_rot_enable,
    output cfg_t                             regs_ingest_cfg,
    output logic        [      JOB_ID_W-1:0] regs_ingest_job_id,
    input  logic                             ingest_regs_job_start,
    input  logic        [        SLOT_W-1:0] ingest_regs_slot,
    input  logic                             ingest_regs_frame_err,
    input  logic                             rot_regs_frame_err,
    input  logic                             rot_regs_job_skip,
    input  logic                             rot_regs_prior_err,
    input  logic                             pack_regs_stat_valid,
    input  logic        [      JOB_ID_W-1:0] pack_regs_stat_job_id,
    input  logic        [STAT_CNT_W_MAX-1:0] pack_regs_stat_clip,
    input  logic        [    STAT_CNT_W-1:0] pack_regs_stat_sat,
    input  bank_state_e [     NUM_BANKS-1:0] store_regs_bank_state,
    output logic                             irq
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_ERR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOB_INFO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG1 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG2 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG3 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD1 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG4 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_JOB = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_CLIP = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_SAT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_POP = 12'h04C;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h414E_5001;

  // field positions
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_COMMIT = 1;

  localparam int CFG0_LAYERS = 0;
  localparam int CFG0_ANTENNAS = 4;
  localparam int CFG0_MOD = 8;
  localparam int CFG0_K = 16;
  localparam int CFG0_GROUP_SIZE = 24;
  localparam int CFG0_BIT_ORDER = 28;
  localparam int CFG1_SUBCARRIERS = 0;
  localparam int CFG1_SYMBOLS = 16;
  localparam int CFG2_LLR_SCALE = 0;
  localparam int CFG2_LLR_CLIP = 8;
  localparam int CFG3_Q1024 = 0;
  localparam int CFG3_NOISE_EXP = 8;
  localparam int CFG3_PRIOR_EN = 12;
  localparam int CFG4_MOD = 0;

  localparam int BUILD_NUM_LANES = 0;
  localparam int BUILD_SOFT_OUTPUT = 2;
  localparam int BUILD_QAM256 = 3;
  localparam int BUILD_LLR_W = 4;
  localparam int BUILD_KMAX = 8;
  localparam int BUILD_GROUPS = 16;
  localparam int BUILD1_QAM1024 = 0;
  localparam int BUILD1_LAYERS8 = 1;
  localparam int BUILD1_PRIOR_INPUT = 2;

  localparam int STATUS_ARMED = 0;
  localparam int STATUS_CONFIGURED = 1;
  localparam int STATUS_BANKS = 2;

  localparam int JOB_INFO_ID = 0;
  localparam int JOB_INFO_STARTED = 8;
  localparam int JOB_INFO_SLOT = 16;

  localparam int STAT_JOB_VALID = 8;

  // commit limits
  localparam int GROUP_SHIFT = $clog2(GROUPS_PER_BANK);
  localparam int CAPACITY_W = GSIZE_W + GROUP_SHIFT + SUBC_W;
  localparam int LLR_CLIP_MAX = (1 << (LLR_W - 1)) - 1;

  // layer counts a commit can pass, and the clip count the statistics keep
  localparam int LAYERS_KEPT_W = $clog2(LAYERS_MAX + 1);
  localparam int CLIP_CNT_W = stat_cnt_width(LAYERS_MAX);

  typedef struct packed {
    logic prior_frame;
    logic job_skipped;
    logic stats_ovf;
    logic samp_frame;
    logic chan_frame;
    logic commit_err;
    logic job_done;
    logic cfg_taken;
  } irq_bits_t;

  // the shadow registers as written, MODn and Q1024 apart
  typedef struct packed {
    logic [LAYERS_W-1:0] layers;
    logic [ANT_W-1:0] antennas;
    logic [NUM_LAYERS_MAX-1:0][MOD_W-1:0] modulation;
    logic [K_W-1:0] k;
    logic [GSIZE_W-1:0] group_size;
    logic [SUBC_W-1:0] subcarriers;
    logic [SYMB_W-1:0] symbols;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [NUM_LAYERS_MAX-1:0] q1024;
    logic [NEXP_W-1:0] noise_exp;
    logic prior_en;
  } shadow_t;

  typedef struct packed {
    logic prior;
    logic noise_exp;
    logic q1024;
    logic llr_clip;
    logic group_limit;
    logic size_zero;
    logic group_size;
    logic qam256;
    logic layers_antennas;
    logic dimensions;
    logic k;
  } commit_err_t;

  localparam int IRQ_W = $bits(irq_bits_t);
  localparam int COMMIT_ERR_W = $bits(commit_err_t);

  // 16/LLR_SCALE as rm * 2^-(f+3), with rm = floor(2^(f+7)/F + 1/2) and f = bitlen(F)
  typedef struct packed {
    logic [RM_W-1:0] rm;
    logic [RF_W-1:0] rf;
  } prior_scale_t;

  localparam int SCALES = 1 << LLR_SCALE_W;

  function automatic prior_scale_t [SCALES-1:0] prior_scale_table();
    int unsigned length;
    prior_scale_table = '0;
    for (int unsigned scale = 1; scale < SCALES; scale++) begin
      length = $clog2(scale + 1);
      prior_scale_table[scale].rf = RF_W'(length);
      prior_scale_table[scale].rm = RM_W'(((1 << (length + 8)) + scale) / (2 * scale));
    end
  endfunction

  logic                              reset_done_q;
  logic                              apb_access;
  logic                              apb_write;
  logic                              apb_read;
  logic                              addr_mapped;
  logic         [    APB_DATA_W-1:0] strobe_mask;
  logic         [    APB_DATA_W-1:0] read_word;

  logic                              ctrl_write;
  logic                              irq_status_write;
  logic                              irq_enable_write;
  logic                              cfg0_write;
  logic                              cfg1_write;
  logic                              cfg2_write;
  logic                              cfg3_write;
  logic                              cfg4_write;
  logic                              stat_pop_write;

  logic                              enable_q;
  logic                              enable_en;
  logic                              configured_q;
  logic                              armed_q;
  logic                              armed_en;

  logic         [    APB_DATA_W-1:0] cfg0_word;
  logic         [    APB_DATA_W-1:0] cfg1_word;
  logic         [    APB_DATA_W-1:0] cfg2_word;
  logic         [    APB_DATA_W-1:0] cfg3_word;
  logic         [    APB_DATA_W-1:0] cfg4_word;
  // reserved bits of the merged words are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    APB_DATA_W-1:0] cfg0_next;
  logic         [    APB_DATA_W-1:0] cfg1_next;
  logic         [    APB_DATA_W-1:0] cfg2_next;
  logic         [    APB_DATA_W-1:0] cfg3_next;
  logic         [    APB_DATA_W-1:0] cfg4_next;
  /* verilator lint_on UNUSEDSIGNAL */
  shadow_t                           shadow_q;
  shadow_t                           shadow_d;
  logic                              shadow_en;
  cfg_t                              shadow_cfg;
  prior_scale_t                      prior_scale;
  cfg_t                              pending_q;
  cfg_t                              active_q;

  commit_err_t                       commit_check;
  commit_err_t                       commit_err_q;
  logic         [    CAPACITY_W-1:0] group_capacity;
  logic                              llr_clip_high;
  logic         [NUM_LAYERS_MAX-1:0] layer_used;
  logic                              commit_request;
  logic                              commit_accept;
  logic                              commit_refuse;
  logic                              take_pending;

  logic         [      JOB_ID_W-1:0] next_job_id_q;
  logic         [      JOB_ID_W-1:0] last_job_id_q;
  logic                              job_started_q;
  logic         [        SLOT_W-1:0] last_slot_q;

  irq_bits_t                         irq_set;
  irq_bits_t                         irq_clear;
  irq_bits_t                         irq_status_q;
  irq_bits_t                         irq_status_d;
  logic                              irq_status_en;
  irq_bits_t                         irq_enable_q;
  irq_bits_t                         irq_enable_d;

  logic                              stats_apb_valid;
  logic         [      JOB_ID_W-1:0] stats_apb_job_id;
  logic         [    CLIP_CNT_W-1:0] stats_apb_clip;
  logic         [    STAT_CNT_W-1:0] stats_apb_sat;
  logic                              stats_irq_overflow;

  if ((LAYERS_MAX != 4) && (LAYERS_MAX != 8)) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  // pready stays low in the cycle the reset is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done_q <= 1'b0;
    end else if (!reset_done_q) begin
      reset_done_q <= 1'b1;
    end
  end

  // apb access phase
  assign apb_access = psel && penable && reset_done_q;
  assign apb_write  = apb_access && pwrite;
  assign apb_read   = apb_access && !pwrite;

  always_comb begin
    case (paddr)
      ADDR_ID, ADDR_BUILD, ADDR_CTRL, ADDR_STATUS: addr_mapped = 1'b1;
      ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_COMMIT_ERR, ADDR_JOB_INFO: addr_mapped = 1'b1;
      ADDR_CFG0, ADDR_CFG1, ADDR_CFG2, ADDR_CFG3, ADDR_BUILD1, ADDR_CFG4: addr_mapped = 1'b1;
      ADDR_STAT_JOB, ADDR_STAT_CLIP, ADDR_STAT_SAT, ADDR_STAT_POP: addr_mapped = 1'b1;
      default: addr_mapped = 1'b0;
    endcase
  end

  assign pready  = apb_access;
  assign pslverr = apb_access && !addr_mapped;

  // byte enables
  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      strobe_mask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

  // write decode
  assign ctrl_write = apb_write && (paddr == ADDR_CTRL);
  assign irq_status_write = apb_write && (paddr == ADDR_IRQ_STATUS);
  assign irq_enable_write = apb_write && (paddr == ADDR_IRQ_ENABLE);
  assign cfg0_write = apb_write && (paddr == ADDR_CFG0);
  assign cfg1_write = apb_write && (paddr == ADDR_CFG1);
  assign cfg2_write = apb_write && (paddr == ADDR_CFG2);
  assign cfg3_write = apb_write && (paddr == ADDR_CFG3);
  assign cfg4_write = apb_write && (paddr == ADDR_CFG4);
  assign stat_pop_write = apb_write && (paddr == ADDR_STAT_POP);

  // enable
  assign enable_en = ctrl_write && pstrb[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (enable_en) begin
      enable_q <= pwdata[CTRL_ENABLE];
    end
  end

  // shadow set
  always_comb begin
    cfg0_word = '0;
    cfg0_word[CFG0_LAYERS+:LAYERS_W] = shadow_q.layers;
    cfg0_word[CFG0_ANTENNAS+:ANT_W] = shadow_q.antennas;
    cfg0_word[CFG0_MOD+:NUM_LAYERS*MOD_W] = shadow_q.modulation[NUM_LAYERS-1:0];
    cfg0_word[CFG0_K+:K_W] = shadow_q.k;
    cfg0_word[CFG0_GROUP_SIZE+:GSIZE_W] = shadow_q.group_size;
    cfg0_word[CFG0_BIT_ORDER] = shadow_q.bit_order;
  end

  always_comb begin
    cfg1_word = '0;
    cfg1_word[CFG1_SUBCARRIERS+:SUBC_W] = shadow_q.subcarriers;
    cfg1_word[CFG1_SYMBOLS+:SYMB_W] = shadow_q.symbols;
  end

  always_comb begin
    cfg2_word = '0;
    cfg2_word[CFG2_LLR_SCALE+:LLR_SCALE_W] = shadow_q.llr_scale;
    cfg2_word[CFG2_LLR_CLIP+:LLR_CLIP_W] = shadow_q.llr_clip;
  end

  always_comb begin
    cfg3_word = '0;
    cfg3_word[CFG3_Q1024+:NUM_LAYERS_MAX] = shadow_q.q1024;
    cfg3_word[CFG3_NOISE_EXP+:NEXP_W] = shadow_q.noise_exp;
    cfg3_word[CFG3_PRIOR_EN] = shadow_q.prior_en;
  end

  always_comb begin
    cfg4_word = '0;
    cfg4_word[CFG4_MOD+:NUM_LAYERS*MOD_W] = shadow_q.modulation[NUM_LAYERS_MAX-1:NUM_LAYERS];
  end

  assign cfg0_next = cfg0_write ? ((cfg0_word & ~strobe_mask) | (pwdata & strobe_mask)) : cfg0_word;
  assign cfg1_next = cfg1_write ? ((cfg1_word & ~strobe_mask) | (pwdata & strobe_mask)) : cfg1_word;
  assign cfg2_next = cfg2_write ? ((cfg2_word & ~strobe_mask) | (pwdata & strobe_mask)) : cfg2_word;
  assign cfg3_next = cfg3_write ? ((cfg3_word & ~strobe_mask) | (pwdata & strobe_mask)) : cfg3_word;
  assign cfg4_next = cfg4_write ? ((cfg4_word & ~strobe_mask) | (pwdata & strobe_mask)) : cfg4_word;

  always_comb begin
    shadow_d.layers = cfg0_next[CFG0_LAYERS+:LAYERS_W];
    shadow_d.antennas = cfg0_next[CFG0_ANTENNAS+:ANT_W];
    shadow_d.modulation[NUM_LAYERS-1:0] = cfg0_next[CFG0_MOD+:NUM_LAYERS*MOD_W];
    shadow_d.modulation[NUM_LAYERS_MAX-1:NUM_LAYERS] = cfg4_next[CFG4_MOD+:NUM_LAYERS*MOD_W];
    shadow_d.k = cfg0_next[CFG0_K+:K_W];
    shadow_d.group_size = cfg0_next[CFG0_GROUP_SIZE+:GSIZE_W];
    shadow_d.bit_order = cfg0_next[CFG0_BIT_ORDER];
    shadow_d.subcarriers = cfg1_next[CFG1_SUBCARRIERS+:SUBC_W];
    shadow_d.symbols = cfg1_next[CFG1_SYMBOLS+:SYMB_W];
    shadow_d.llr_scale = cfg2_next[CFG2_LLR_SCALE+:LLR_SCALE_W];
    shadow_d.llr_clip = cfg2_next[CFG2_LLR_CLIP+:LLR_CLIP_W];
    shadow_d.q1024 = cfg3_next[CFG3_Q1024+:NUM_LAYERS_MAX];
    shadow_d.noise_exp = cfg3_next[CFG3_NOISE_EXP+:NEXP_W];
    shadow_d.prior_en = cfg3_next[CFG3_PRIOR_EN];
  end

  assign shadow_en = cfg0_write || cfg1_write || cfg2_write || cfg3_write || cfg4_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (shadow_en) begin
      shadow_q <= shadow_d;
    end
  end

  // the scale factor is read in the commit cycle, so no divider sits behind LLR_SCALE
  if (PRIOR_INPUT) begin : g_prior_scale
    localparam prior_scale_t [SCALES-1:0] PRIOR_SCALE = prior_scale_table();

    assign prior_scale = PRIOR_SCALE[shadow_q.llr_scale];
  end else begin : g_no_prior_scale
    assign prior_scale = '0;
  end

  // configuration the shadow set commits
  // no accepted commit has more than LAYERS_MAX layers, so the count's top bit and the layers
  // beyond the build are left at zero, and the pending and active sets keep the build's size
  always_comb begin
    shadow_cfg.layers   = LAYERS_W'(shadow_q.layers[LAYERS_KEPT_W-1:0]);
    shadow_cfg.antennas = shadow_q.antennas;
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      shadow_cfg.modulation[layer] = (layer < LAYERS_MAX) ?
          mod_e'({1'b0, shadow_q.modulation[layer]}) : MOD_QPSK;
    end
    shadow_cfg.k = shadow_q.k;
    shadow_cfg.group_size = shadow_q.group_size;
    shadow_cfg.subcarriers = shadow_q.subcarriers;
    shadow_cfg.symbols = shadow_q.symbols;
    shadow_cfg.llr_scale = shadow_q.llr_scale;
    shadow_cfg.llr_clip = shadow_q.llr_clip;
    shadow_cfg.bit_order = shadow_q.bit_order;
    shadow_cfg.noise_exp = '0;
    shadow_cfg.prior_en = PRIOR_INPUT && shadow_q.prior_en;
    shadow_cfg.prior_rm = prior_scale.rm;
    shadow_cfg.prior_rf = prior_scale.rf;
    if (QAM1024) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        if (shadow_q.q1024[layer]) shadow_cfg.modulation[layer] = MOD_QAM1024;
      end
      shadow_cfg.noise_exp = shadow_q.noise_exp;
    end
  end

  // commit checks
  if (LLR_CLIP_MAX < (1 << LLR_CLIP_W) - 1) begin : g_clip_limit
    assign llr_clip_high = shadow_q.llr_clip > LLR_CLIP_W'(LLR_CLIP_MAX);
  end else begin : g_clip_field
    assign llr_clip_high = 1'b0;
  end

  assign group_capacity = CAPACITY_W'(shadow_q.group_size) << GROUP_SHIFT;

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      layer_used[layer] = LAYERS_W'(layer) < shadow_q.layers;
    end
  end

  always_comb begin
    commit_check = '0;
    commit_check.k = (shadow_q.k == '0) || (shadow_q.k > K_W'(KMAX));
    commit_check.dimensions = (shadow_q.layers == '0) || (shadow_q.layers > LAYERS_W'(LAYERS_MAX))
        || (shadow_q.antennas == '0) || (shadow_q.antennas > ANT_W'(NUM_ANT));
    commit_check.layers_antennas = ANT_W'(shadow_q.layers) > shadow_q.antennas;
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      if (!QAM256 && layer_used[layer] && !(QAM1024 && shadow_q.q1024[layer])
          && (shadow_q.modulation[layer] == MOD_W'(MOD_QAM256))) begin
        commit_check.qam256 = 1'b1;
      end
    end
    commit_check.group_size = (shadow_q.group_size == '0)
        || (shadow_q.group_size > GSIZE_W'(GSIZE_MAX));
    commit_check.size_zero = (shadow_q.subcarriers == '0) || (shadow_q.symbols == '0);
    commit_check.group_limit = CAPACITY_W'(shadow_q.subcarriers) > group_capacity;
    commit_check.llr_clip = SOFT_OUTPUT && ((shadow_q.llr_clip == '0) || llr_clip_high);
    commit_check.q1024 = !QAM1024 && ((shadow_q.q1024 & layer_used) != '0);
    commit_check.noise_exp = !QAM1024 && (shadow_q.noise_exp != '0);
    commit_check.prior = shadow_q.prior_en && (!PRIOR_INPUT || (shadow_q.llr_scale == '0));
  end

  assign commit_request = ctrl_write && pstrb[0] && pwdata[CTRL_COMMIT];
  assign commit_accept  = commit_request && (commit_check == '0);
  assign commit_refuse  = commit_request && (commit_check != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_err_q <= '0;
    end else if (commit_refuse) begin
      commit_err_q <= commit_check;
    end
  end

  // pending and active sets
  assign take_pending = ingest_regs_job_start && armed_q;
  assign armed_en = commit_accept || take_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (commit_accept) begin
      pending_q <= shadow_cfg;
    end
  end

  // a commit in the cycle of a job start arms the following job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (armed_en) begin
      armed_q <= commit_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_q <= 1'b0;
    end else if (commit_accept) begin
      configured_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (take_pending) begin
      active_q <= pending_q;
    end
  end

  assign regs_ingest_cfg = armed_q ? pending_q : active_q;
  assign regs_ingest_enable = enable_q && configured_q;
  assign regs_rot_enable = enable_q;

  // job ids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_job_id_q <= '0;
    end else if (ingest_regs_job_start) begin
      next_job_id_q <= next_job_id_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_job_id_q <= '0;
      job_started_q <= 1'b0;
      last_slot_q   <= '0;
    end else if (ingest_regs_job_start) begin
      last_job_id_q <= next_job_id_q;
      job_started_q <= 1'b1;
      last_slot_q   <= ingest_regs_slot;
    end
  end

  assign regs_ingest_job_id = next_job_id_q;

  // statistics
  if (CLIP_CNT_W < STAT_CNT_W_MAX) begin : g_clip_narrow
    // the packer drives the clip count's upper bits zero in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clip;
    assign unused_clip = ^pack_regs_stat_clip[STAT_CNT_W_MAX-1:CLIP_CNT_W];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  anp_regs_stats #(
      .DEPTH     (STATS_DEPTH),
      .JOB_ID_W  (JOB_ID_W),
      .CLIP_CNT_W(CLIP_CNT_W),
      .STAT_CNT_W(STAT_CNT_W)
  ) u_stats (
      .clk               (clk),
      .rst_n             (rst_n),
      .pack_stats_valid  (pack_regs_stat_valid),
      .pack_stats_job_id (pack_regs_stat_job_id),
      .pack_stats_clip   (pack_regs_stat_clip[CLIP_CNT_W-1:0]),
      .pack_stats_sat    (pack_regs_stat_sat),
      .apb_stats_pop     (stat_pop_write),
      .stats_apb_valid   (stats_apb_valid),
      .stats_apb_job_id  (stats_apb_job_id),
      .stats_apb_clip    (stats_apb_clip),
      .stats_apb_sat     (stats_apb_sat),
      .stats_irq_overflow(stats_irq_overflow)
  );

  // interrupt status, a set wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set.cfg_taken = take_pending;
    irq_set.job_done = pack_regs_stat_valid;
    irq_set.commit_err = commit_refuse;
    irq_set.chan_frame = ingest_regs_frame_err;
    irq_set.samp_frame = rot_regs_frame_err;
    irq_set.stats_ovf = stats_irq_overflow;
    irq_set.job_skipped = rot_regs_job_skip;
    irq_set.prior_frame = PRIOR_INPUT && rot_regs_prior_err;
  end

  assign irq_clear = irq_status_write ? irq_bits_t'(pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_status_en = irq_status_write || (irq_set != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_status_en) begin
      irq_status_q <= irq_status_d;
    end
  end

  assign irq_enable_d = irq_bits_t'((irq_enable_q & ~strobe_mask[IRQ_W-1:0])
      | (pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // read data
  always_comb begin
    read_word = '0;
    case (paddr)
      ADDR_ID: read_word = ID_VALUE;
      ADDR_BUILD: begin
        read_word[BUILD_NUM_LANES+:2] = 2'(NUM_LANES);
        read_word[BUILD_SOFT_OUTPUT] = SOFT_OUTPUT;
        read_word[BUILD_QAM256] = QAM256;
        read_word[BUILD_LLR_W+:4] = 4'(LLR_W);
        read_word[BUILD_KMAX+:8] = 8'(KMAX);
        read_word[BUILD_GROUPS+:16] = 16'(GROUPS_PER_BANK);
      end
      ADDR_CTRL: read_word[CTRL_ENABLE] = enable_q;
      ADDR_STATUS: begin
        read_word[STATUS_ARMED] = armed_q;
        read_word[STATUS_CONFIGURED] = configured_q;
        read_word[STATUS_BANKS+:2*NUM_BANKS] = store_regs_bank_state;
        read_word[STATUS_BANKS+2*NUM_BANKS] = stats_apb_valid;
      end
      ADDR_IRQ_STATUS: read_word[IRQ_W-1:0] = irq_status_q;
      ADDR_IRQ_ENABLE: read_word[IRQ_W-1:0] = irq_enable_q;
      ADDR_COMMIT_ERR: read_word[COMMIT_ERR_W-1:0] = commit_err_q;
      ADDR_JOB_INFO: begin
        read_word[JOB_INFO_ID+:JOB_ID_W] = last_job_id_q;
        read_word[JOB_INFO_STARTED] = job_started_q;
        read_word[JOB_INFO_SLOT+:SLOT_W] = last_slot_q;
      end
      ADDR_CFG0: read_word = cfg0_word;
      ADDR_CFG1: read_word = cfg1_word;
      ADDR_CFG2: read_word = cfg2_word;
      ADDR_CFG3: read_word = cfg3_word;
      ADDR_BUILD1: begin
        read_word[BUILD1_QAM1024] = QAM1024;
        read_word[BUILD1_LAYERS8] = (LAYERS_MAX == 8);
        read_word[BUILD1_PRIOR_INPUT] = PRIOR_INPUT;
      end
      ADDR_CFG4: read_word = cfg4_word;
      ADDR_STAT_JOB: begin
        read_word[JOB_ID_W-1:0]   = stats_apb_job_id;
        read_word[STAT_JOB_VALID] = stats_apb_valid;
      end
      ADDR_STAT_CLIP: read_word[CLIP_CNT_W-1:0] = stats_apb_clip;
      ADDR_STAT_SAT: read_word[STAT_CNT_W-1:0] = stats_apb_sat;
      default: read_word = '0;
    endcase
  end

  assign prdata = apb_read ? read_word : '0;

endmodule
