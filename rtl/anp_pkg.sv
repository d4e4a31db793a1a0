package anp_pkg;

  // build defaults
  localparam int unsigned NUM_LANES_DEF = 2;
  localparam bit SOFT_OUTPUT_DEF = 1'b1;
  localparam bit QAM256_DEF = 1'b1;
  localparam bit QAM1024_DEF = 1'b0;
  localparam bit PRIOR_INPUT_DEF = 1'b0;
  localparam int unsigned LAYERS_MAX_DEF = 4;
  localparam int unsigned KMAX_DEF = 32;
  localparam int unsigned LLR_W_DEF = 8;
  localparam int unsigned GROUPS_PER_BANK_DEF = 1024;

  // block dimensions
  localparam int unsigned NUM_ANT = 8;
  localparam int unsigned NUM_LAYERS = 4;
  localparam int unsigned NUM_LEVELS = 2 * NUM_LAYERS;
  localparam int unsigned NUM_OFFDIAG = 6;
  localparam int unsigned BEATS_PER_GROUP = NUM_ANT * NUM_LAYERS;
  localparam int unsigned NUM_BITS = 32;
  localparam int unsigned BITS_PER_LAYER = 8;
  localparam int unsigned BITS_PER_LAYER_MAX = 10;

  // sizes of the 8-layer build, which the shared types carry in every build
  localparam int unsigned NUM_LAYERS_MAX = 8;
  localparam int unsigned NUM_OFFDIAG_MAX = NUM_LAYERS_MAX * (NUM_LAYERS_MAX - 1) / 2;
  localparam int unsigned NUM_BITS_MAX = NUM_LAYERS_MAX * BITS_PER_LAYER_MAX;
  localparam int unsigned NUM_BANKS = 2;

  // port widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned CPLX_W = 2 * SAMPLE_W;
  localparam int unsigned CHAN_DATA_W = CPLX_W;
  localparam int unsigned NOISE_W = 16;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned CHAN_USER_W = NOISE_W + 1 + SLOT_W;
  localparam int unsigned SAMP_DATA_W = NUM_ANT * CPLX_W;
  localparam int unsigned SAMP_USER_W = SLOT_W;
  localparam int unsigned JOB_ID_W = 8;
  localparam int unsigned OUT_USER_W = 16;

  // configuration fields
  localparam int unsigned LAYERS_W = 4;
  localparam int unsigned ANT_W = 4;
  localparam int unsigned MOD_W = 2;
  localparam int unsigned MOD_CODE_W = 3;
  localparam int unsigned NEXP_W = 4;
  localparam int unsigned K_W = 6;
  localparam int unsigned GSIZE_W = 4;
  localparam int unsigned SUBC_W = 12;
  localparam int unsigned SYMB_W = 8;
  localparam int unsigned LLR_SCALE_W = 8;
  localparam int unsigned LLR_CLIP_W = 7;
  localparam int unsigned GSIZE_MAX = 12;

  // datapath formats
  localparam int unsigned A_W = 18;
  localparam int unsigned QH_W = 16;
  localparam int unsigned R_W = 16;
  localparam int unsigned Z_W = 22;
  localparam int unsigned U_W = 22;
  localparam int unsigned Z_W_MAX = 24;
  localparam int unsigned U_W_MAX = 24;
  localparam int unsigned BETA_W = 30;
  localparam int unsigned RHO_W = 30;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned NSM_W = 16;
  localparam int unsigned NSE_W = 6;
  localparam int unsigned PED_W = 16;
  localparam int unsigned SYM_W = 5;
  localparam int unsigned SYM_W_NO256 = 4;
  localparam int unsigned SYM_W_MAX = 6;
  localparam int unsigned SLOT_IDX_W = 5;
  localparam int unsigned RANK_W = 3;
  localparam int unsigned PERM_W = 3;
  localparam int unsigned PED_SHIFT = 17;
  localparam int unsigned PU_W = 4;
  localparam int unsigned PED_UNIT_MAX = 15;
  localparam logic [PED_W-1:0] PED_MAX = '1;

  // children per parent
  localparam int unsigned CAP_TOP = 8;
  localparam int unsigned CAP_LOW = 4;
  localparam int unsigned CAP_NARROW = 2;

  // group and job counters
  localparam int unsigned GROUP_W = 10;
  localparam int unsigned GCOUNT_W = GROUP_W + 1;
  localparam int unsigned RE_W = SUBC_W + SYMB_W;
  localparam int unsigned STAT_CNT_W = 24;
  localparam int unsigned STAT_CNT_W_MAX = 27;
  localparam int unsigned STATS_DEPTH = 8;
  localparam int unsigned RESULT_DEPTH = 64;
  localparam int unsigned RESULT_DEPTH_L8 = 256;
  // a-priori input
  localparam int unsigned LLR_W_MAX = 8;
  localparam int unsigned AXIS_BITS_MAX = 5;
  localparam int unsigned PEN_W = 14;
  localparam int unsigned WM_W = 12;
  localparam int unsigned WM_FRAC = 5;
  localparam int unsigned RM_W = 9;
  localparam int unsigned RF_W = 4;
  localparam int unsigned PD_W = 5;
  localparam int unsigned PED_DOWN_MAX = 16;

  typedef enum logic [MOD_CODE_W-1:0] {
    MOD_QPSK    = 3'd0,
    MOD_QAM16   = 3'd1,
    MOD_QAM64   = 3'd2,
    MOD_QAM256  = 3'd3,
    MOD_QAM1024 = 3'd4
  } mod_e;

  typedef enum logic [1:0] {
    BANK_FREE  = 2'd0,
    BANK_FILL  = 2'd1,
    BANK_READY = 2'd2,
    BANK_READ  = 2'd3
  } bank_state_e;

  // constellation normalization, round(2^16 / sqrt(E))
  localparam logic [15:0] NORM_QPSK = 16'd46341;
  localparam logic [15:0] NORM_QAM16 = 16'd20724;
  localparam logic [15:0] NORM_QAM64 = 16'd10112;
  localparam logic [15:0] NORM_QAM256 = 16'd5026;
  localparam logic [15:0] NORM_QAM1024 = 16'd2510;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx16_t;

  // sized for the largest build, a narrower build sign-extends
  typedef struct packed {
    logic signed [Z_W_MAX-1:0] im;
    logic signed [Z_W_MAX-1:0] re;
  } cplxz_t;

  typedef struct packed {
    logic signed [SYM_W_MAX-1:0] im;
    logic signed [SYM_W_MAX-1:0] re;
  } sym_t;

  // job configuration, prior fields on top
  typedef struct packed {
    logic prior_en;
    logic [RM_W-1:0] prior_rm;
    logic [RF_W-1:0] prior_rf;
    logic [LAYERS_W-1:0] layers;
    logic [ANT_W-1:0] antennas;
    mod_e [NUM_LAYERS_MAX-1:0] modulation;
    logic [K_W-1:0] k;
    logic [GSIZE_W-1:0] group_size;
    logic [SUBC_W-1:0] subcarriers;
    logic [SYMB_W-1:0] symbols;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [NEXP_W-1:0] noise_exp;
  } cfg_t;

  // bank descriptor
  typedef struct packed {
    cfg_t cfg;
    logic [JOB_ID_W-1:0] job_id;
    logic [SLOT_W-1:0] slot;
  } desc_t;

  // matrix tag from ingest to qr
  typedef struct packed {
    logic bank;
    logic [GROUP_W-1:0] group;
  } mtag_t;

  // framing of one s_chan beat, decided as the port accepts it
  typedef struct packed {
    logic start;
    logic drop;
    logic last_group;
    logic early_end;
    logic error;
  } chan_mark_t;

  // group entry, rows and columns in qr step order
  typedef struct packed {
    logic [WM_W-1:0] prior_wm;
    logic [PD_W-1:0] ped_down;
    cplx16_t [NUM_LAYERS_MAX-1:0][NUM_ANT-1:0] qh;
    logic [NUM_LAYERS_MAX-1:0][R_W-1:0] r_diag;
    cplx16_t [NUM_OFFDIAG_MAX-1:0] r_off;
    logic [NUM_LAYERS_MAX-1:0][PERM_W-1:0] perm;
    logic [NUM_LAYERS_MAX-1:0][BETA_W-1:0] beta;
    logic [NUM_LAYERS_MAX-1:0][RHO_W-1:0] rho;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic signed [EXP_W-1:0] exponent;
    logic [PU_W-1:0] ped_unit;
  } grp_entry_t;

  localparam int unsigned GRP_ENTRY_W = $bits(grp_entry_t);

  // vector context, level fields in detection order
  typedef struct packed {
    logic prior_en;
    logic [PD_W-1:0] ped_down;
    logic [K_W-1:0] k;
    logic [LAYERS_W-1:0] layers;
    mod_e [NUM_LAYERS_MAX-1:0] modulation;
    logic [NUM_LAYERS_MAX-1:0][PERM_W-1:0] perm;
    logic narrow;
    logic [NUM_LAYERS_MAX-1:0][R_W-1:0] r_diag;
    cplx16_t [NUM_OFFDIAG_MAX-1:0] r_off;
    logic [NUM_LAYERS_MAX-1:0][BETA_W-1:0] beta;
    logic [NUM_LAYERS_MAX-1:0][RHO_W-1:0] rho;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [PU_W-1:0] ped_unit;
    logic [JOB_ID_W-1:0] job_id;
    logic last;
    logic pad;
  } vctx_t;

  // prior of one label bit, penalty in ped lsb
  typedef struct packed {
    logic neg;
    logic [PEN_W-1:0] pen;
  } bprior_t;
  // priors of one axis, label bit n at index n
  typedef struct packed {bprior_t [AXIS_BITS_MAX-1:0] bits;} aprior_t;
  // priors of one re, detection index j, axis 0 real and 1 imaginary
  typedef struct packed {aprior_t [NUM_LAYERS_MAX-1:0][1:0] axis;} dprior_t;
  // clipped prior codes of one re in m_out slot order, sign-extended
  typedef struct packed {logic [NUM_BITS_MAX-1:0][LLR_W_MAX-1:0] code;} pcode_t;
  // rotated observation of one RE
  typedef struct packed {
    cplxz_t [NUM_LAYERS_MAX-1:0] z;
    vctx_t ctx;
  } vec_t;

  // per-layer slice used by one pair of levels
  typedef struct packed {
    logic prior_en;
    logic [PD_W-1:0] ped_down;
    aprior_t [1:0] prior;
    logic used;
    mod_e modulation;
    logic narrow;
    logic [R_W-1:0] r_diag;
    cplx16_t [NUM_LAYERS_MAX-2:0] r_off;
    logic [BETA_W-1:0] beta;
    logic [RHO_W-1:0] rho;
    logic [PU_W-1:0] ped_unit;
    logic coarse;
    cplxz_t z;
  } lvl_ctx_t;

  // fields the llr generator needs
  typedef struct packed {
    logic prior_en;
    logic [LAYERS_W-1:0] layers;
    mod_e [NUM_LAYERS_MAX-1:0] modulation;
    logic [NUM_LAYERS_MAX-1:0][PERM_W-1:0] perm;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [JOB_ID_W-1:0] job_id;
    logic last;
    logic pad;
  } lctx_t;

  // sort key, most significant field first
  typedef struct packed {
    logic invalid;
    logic [PED_W-1:0] ped;
    logic [SLOT_IDX_W-1:0] parent_slot;
    logic [RANK_W-1:0] child_rank;
  } skey_t;

  localparam int unsigned SKEY_W = $bits(skey_t);

  typedef struct packed {
    sym_t [NUM_LAYERS_MAX-1:0] x;
    logic signed [U_W_MAX-1:0] u_im;
  } spay_t;

  // survivor and parent entry
  typedef struct packed {
    skey_t key;
    spay_t pay;
  } surv_t;

  localparam int unsigned SURV_W = $bits(surv_t);

  // parent entry as a level reads it, the slot and rank are left upstream
  typedef struct packed {
    logic invalid;
    logic [PED_W-1:0] ped;
    spay_t pay;
  } lvl_parent_t;

  // final list entry as the llr generator reads it
  typedef struct packed {
    logic invalid;
    logic [PED_W-1:0] ped;
    sym_t [NUM_LAYERS_MAX-1:0] x;
  } final_t;

  // bits an axis symbol needs, odd -31..31, -15..15 or -7..7
  function automatic int unsigned sym_width(input bit qam256, input bit qam1024 = 1'b0);
    return qam1024 ? SYM_W_MAX : (qam256 ? SYM_W : SYM_W_NO256);
  endfunction

  // rotated observation and residual bits of a build, one more for 1024-QAM and for 8 layers
  function automatic int unsigned z_width(input bit qam1024, input int unsigned layers_max = 4);
    return Z_W + (qam1024 ? 1 : 0) + (layers_max > NUM_LAYERS ? 1 : 0);
  endfunction

  function automatic int unsigned u_width(input bit qam1024, input int unsigned layers_max = 4);
    return U_W + (qam1024 ? 1 : 0) + (layers_max > NUM_LAYERS ? 1 : 0);
  endfunction

  // layer-count dependent sizes of a build
  function automatic int unsigned levels(input int unsigned layers_max);
    return 2 * layers_max;
  endfunction

  function automatic int unsigned offdiag_count(input int unsigned layers_max);
    return layers_max * (layers_max - 1) / 2;
  endfunction

  function automatic int unsigned perm_width(input int unsigned layers_max);
    return (layers_max > NUM_LAYERS) ? PERM_W : PERM_W - 1;
  endfunction

  function automatic int unsigned beats_per_group(input int unsigned layers_max);
    return NUM_ANT * layers_max;
  endfunction

  function automatic int unsigned qr_rows(input int unsigned layers_max);
    return NUM_ANT + layers_max;
  endfunction

  // position of r(k, j), k < j, in the off-diagonal list, row by row
  function automatic int unsigned offdiag_index(input int unsigned k, input int unsigned j,
                                                input int unsigned layers_max = 4);
    return k * layers_max - k * (k + 1) / 2 + (j - k - 1);
  endfunction

  // group entry bits a build stores: its layers, ped_unit with 1024-QAM or priors, the prior
  // fields only with priors
  function automatic int unsigned grp_entry_width(
      input bit qam1024, input int unsigned layers_max = 4, input bit prior = 1'b0);
    return layers_max * NUM_ANT * CPLX_W + layers_max * R_W + offdiag_count(layers_max) * CPLX_W +
        layers_max * (perm_width(layers_max) + BETA_W + RHO_W) + NSM_W + NSE_W + EXP_W +
        ((qam1024 || prior) ? PU_W : 0) + (prior ? PD_W + WM_W : 0);
  endfunction

  // label bits of a build, per layer and per re
  function automatic int unsigned layer_bits(input bit qam1024);
    return qam1024 ? BITS_PER_LAYER_MAX : BITS_PER_LAYER;
  endfunction

  function automatic int unsigned out_bits(input bit qam1024, input int unsigned layers_max = 4);
    return layers_max * layer_bits(qam1024);
  endfunction

  // result entries a lane, enough for the vectors in flight at small k
  function automatic int unsigned result_depth(input int unsigned layers_max);
    return (layers_max > 4) ? RESULT_DEPTH_L8 : RESULT_DEPTH;
  endfunction

  // survivor entry as the levels store it, the surv_t fields with narrowed symbols
  function automatic int unsigned stored_surv_width(input bit qam256, input bit qam1024 = 1'b0,
                                                    input int unsigned layers_max = 4);
    return SKEY_W + 2 * layers_max * sym_width(qam256, qam1024) + u_width(qam1024, layers_max);
  endfunction

  // statistics of a build
  function automatic int unsigned stat_cnt_width(input int unsigned layers_max);
    return (layers_max > NUM_LAYERS) ? STAT_CNT_W_MAX : STAT_CNT_W;
  endfunction

  // detection result of one RE, whose llrs travel beside it at the build's LLR_W
  localparam int unsigned CLIP_COUNT_W = 7;

  function automatic int unsigned clip_count_width(input int unsigned layers_max);
    return (layers_max > NUM_LAYERS) ? CLIP_COUNT_W : CLIP_COUNT_W - 1;
  endfunction

  typedef struct packed {
    logic [NUM_BITS_MAX-1:0] hard;
    logic [JOB_ID_W-1:0] job_id;
    logic ped_sat;
    logic [CLIP_COUNT_W-1:0] clip_count;
    logic last;
    logic pad;
  } result_t;

  localparam int unsigned RESULT_W = $bits(result_t);

  // result bits a build keeps, hard bits above out_bits and the clip count's top bit dropped
  function automatic int unsigned result_width(input bit qam1024,
                                               input int unsigned layers_max = 4);
    return RESULT_W - NUM_BITS_MAX + out_bits(qam1024, layers_max) - CLIP_COUNT_W +
        clip_count_width(layers_max);
  endfunction

  // slots a build fills, a build without 256-QAM leaves 8l+6 and 8l+7 at zero
  localparam int unsigned LAYER_SLOTS_NO256 = BITS_PER_LAYER - 2;

  function automatic logic [NUM_BITS_MAX-1:0] slot_mask(input bit qam256, input bit qam1024 = 1'b0,
                                                        input int unsigned layers_max = 4);
    for (int slot = 0; slot < NUM_BITS_MAX; slot++) begin
      slot_mask[slot] = (slot < out_bits(qam1024, layers_max)) &&
          (qam256 || ((slot % BITS_PER_LAYER) < LAYER_SLOTS_NO256));
    end
  endfunction

  // prior data bits of a build
  function automatic int unsigned prior_data_width(input bit qam1024, input int unsigned layers_max,
                                                   input int unsigned llr_w);
    return out_bits(qam1024, layers_max) * llr_w;
  endfunction
  // points per real axis
  function automatic logic [5:0] axis_points(input mod_e modulation);
    case (modulation)
      MOD_QPSK: axis_points = 6'd2;
      MOD_QAM16: axis_points = 6'd4;
      MOD_QAM64: axis_points = 6'd8;
      MOD_QAM1024: axis_points = 6'd32;
      default: axis_points = 6'd16;
    endcase
  endfunction

  function automatic logic [15:0] norm_const(input mod_e modulation);
    case (modulation)
      MOD_QPSK: norm_const = NORM_QPSK;
      MOD_QAM16: norm_const = NORM_QAM16;
      MOD_QAM64: norm_const = NORM_QAM64;
      MOD_QAM1024: norm_const = NORM_QAM1024;
      default: norm_const = NORM_QAM256;
    endcase
  endfunction

endpackage
