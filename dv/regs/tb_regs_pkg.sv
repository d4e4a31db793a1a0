package tb_regs_pkg;

  import anp_pkg::*;

  // offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_COMMIT_ERR = 12'h018;
  localparam logic [11:0] ADDR_JOB_INFO = 12'h01C;
  localparam logic [11:0] ADDR_CFG0 = 12'h020;
  localparam logic [11:0] ADDR_CFG1 = 12'h024;
  localparam logic [11:0] ADDR_CFG2 = 12'h028;
  localparam logic [11:0] ADDR_CFG3 = 12'h02C;
  localparam logic [11:0] ADDR_BUILD1 = 12'h030;
  localparam logic [11:0] ADDR_CFG4 = 12'h034;
  localparam logic [11:0] ADDR_STAT_JOB = 12'h040;
  localparam logic [11:0] ADDR_STAT_CLIP = 12'h044;
  localparam logic [11:0] ADDR_STAT_SAT = 12'h048;
  localparam logic [11:0] ADDR_STAT_POP = 12'h04C;

  localparam int NUM_MAPPED = 18;
  localparam logic [11:0] MAPPED[NUM_MAPPED] = '{
      ADDR_ID,
      ADDR_BUILD,
      ADDR_CTRL,
      ADDR_STATUS,
      ADDR_IRQ_STATUS,
      ADDR_IRQ_ENABLE,
      ADDR_COMMIT_ERR,
      ADDR_JOB_INFO,
      ADDR_CFG0,
      ADDR_CFG1,
      ADDR_CFG2,
      ADDR_CFG3,
      ADDR_BUILD1,
      ADDR_CFG4,
      ADDR_STAT_JOB,
      ADDR_STAT_CLIP,
      ADDR_STAT_SAT,
      ADDR_STAT_POP
  };

  localparam logic [31:0] ID_VALUE = 32'h414E_5001;

  // writable bits
  localparam logic [31:0] CFG0_BITS = 32'h1F3F_FFFF;
  localparam logic [31:0] CFG1_BITS = 32'h00FF_0FFF;
  localparam logic [31:0] CFG2_BITS = 32'h0000_7FFF;
  localparam logic [31:0] CFG3_BITS = 32'h0000_1FFF;
  localparam logic [31:0] CFG4_BITS = 32'h0000_00FF;
  localparam logic [31:0] IRQ_BITS = 32'h0000_00FF;

  // control bits
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COMMIT = 32'h2;

  // status bits
  localparam logic [31:0] STATUS_ARMED = 32'h01;
  localparam logic [31:0] STATUS_CONFIGURED = 32'h02;
  localparam logic [31:0] STATUS_STATS_VALID = 32'h40;

  // interrupt bits
  localparam logic [6:0] IRQ_CFG_TAKEN = 7'h01;
  localparam logic [6:0] IRQ_JOB_DONE = 7'h02;
  localparam logic [6:0] IRQ_COMMIT_ERR = 7'h04;
  localparam logic [6:0] IRQ_CHAN_FRAME = 7'h08;
  localparam logic [6:0] IRQ_SAMP_FRAME = 7'h10;
  localparam logic [6:0] IRQ_STATS_OVF = 7'h20;
  localparam logic [6:0] IRQ_JOB_SKIPPED = 7'h40;
  localparam logic [7:0] IRQ_PRIOR_FRAME = 8'h80;

  // commit reasons
  typedef logic [10:0] reasons_t;

  localparam reasons_t ERR_K = 11'h001;
  localparam reasons_t ERR_DIMENSIONS = 11'h002;
  localparam reasons_t ERR_LAYERS_ANTENNAS = 11'h004;
  localparam reasons_t ERR_QAM256 = 11'h008;
  localparam reasons_t ERR_GROUP_SIZE = 11'h010;
  localparam reasons_t ERR_SIZE_ZERO = 11'h020;
  localparam reasons_t ERR_GROUP_LIMIT = 11'h040;
  localparam reasons_t ERR_LLR_CLIP = 11'h080;
  localparam reasons_t ERR_Q1024 = 11'h100;
  localparam reasons_t ERR_NOISE_EXP = 11'h200;
  localparam reasons_t ERR_PRIOR = 11'h400;

  localparam int CFG3_PRIOR_EN = 12;

  // cfg_t modulation codes
  localparam logic [2:0] CODE_QAM1024 = 3'd4;

  typedef struct packed {
    logic [31:0] cfg0;
    logic [31:0] cfg1;
    logic [31:0] cfg2;
    logic [31:0] cfg3;
    logic [31:0] cfg4;
  } cfg_words_t;

  // the packer's per-job clip count, 27 bits wide in every build
  localparam int CLIP_PORT_W = 27;
  typedef logic [CLIP_PORT_W-1:0] clip_count_t;

  // one cycle of the ingest, rotation and packer outputs
  typedef struct packed {
    logic job_start;
    logic [7:0] slot;
    logic chan_frame;
    logic samp_frame;
    logic job_skip;
    logic prior_err;
    logic stat_valid;
    logic [7:0] stat_job_id;
    clip_count_t stat_clip;
    logic [23:0] stat_sat;
  } pulses_t;

  typedef struct packed {
    logic [7:0]  job_id;
    clip_count_t clip;
    logic [23:0] sat;
  } stat_entry_t;

  // STAT_CLIP bits, 27 in the 8-layer build
  function automatic clip_count_t clip_mask(int layers_max);
    return (layers_max > 4) ? clip_count_t'('1) : clip_count_t'(24'hFF_FFFF);
  endfunction

  function automatic logic [31:0] make_cfg0(int layers, int antennas, logic [7:0] modulation, int k,
                                            int group_size, int bit_order);
    logic [31:0] word;
    word = '0;
    word[3:0] = 4'(layers);
    word[7:4] = 4'(antennas);
    word[15:8] = modulation;
    word[21:16] = 6'(k);
    word[27:24] = 4'(group_size);
    word[28] = 1'(bit_order);
    return word;
  endfunction

  function automatic logic [31:0] make_cfg1(int subcarriers, int symbols);
    logic [31:0] word;
    word = '0;
    word[11:0] = 12'(subcarriers);
    word[23:16] = 8'(symbols);
    return word;
  endfunction

  function automatic logic [31:0] make_cfg2(int llr_scale, int llr_clip);
    logic [31:0] word;
    word = '0;
    word[7:0] = 8'(llr_scale);
    word[14:8] = 7'(llr_clip);
    return word;
  endfunction

  function automatic logic [31:0] make_cfg3(logic [7:0] q1024, int noise_exp, bit prior_en = 1'b0);
    logic [31:0] word;
    word = '0;
    word[7:0] = q1024;
    word[11:8] = 4'(noise_exp);
    word[CFG3_PRIOR_EN] = prior_en;
    return word;
  endfunction

  // 16/LLR_SCALE = rm * 2^-(f+3) with f = bitlen(F), worked out in floating point
  typedef struct packed {
    logic [8:0] rm;
    logic [3:0] rf;
  } prior_scale_t;

  function automatic prior_scale_t prior_scale_ref(int scale);
    prior_scale_t result;
    int length;
    result = '0;
    if (scale == 0) return result;
    length = 0;
    while ((2 ** length) <= scale) length++;
    result.rf = 4'(length);
    result.rm = 9'(int'($floor((2.0 ** (length + 7)) / real'(scale) + 0.5)));
    return result;
  endfunction

  // MOD4 to MOD7
  function automatic logic [31:0] make_cfg4(logic [7:0] modulation);
    return {24'b0, modulation};
  endfunction

  // MODn of layer n, from CFG0 or CFG4
  function automatic logic [1:0] mod_field(cfg_words_t words, int layer);
    return (layer < 4) ? words.cfg0[8+2*layer+:2] : words.cfg4[2*(layer-4)+:2];
  endfunction

  // the configuration carried by the shadow words, layers beyond the build zero
  function automatic cfg_t words_to_cfg(cfg_words_t words, bit qam1024, int layers_max,
                                        bit prior_input = 1'b0);
    cfg_t cfg;
    prior_scale_t scale;
    cfg.layers   = words.cfg0[3:0];
    cfg.antennas = words.cfg0[7:4];
    for (int layer = 0; layer < 8; layer++) begin
      if (layer >= layers_max) begin
        cfg.modulation[layer] = MOD_QPSK;
      end else if (qam1024 && words.cfg3[layer]) begin
        cfg.modulation[layer] = mod_e'(CODE_QAM1024);
      end else begin
        cfg.modulation[layer] = mod_e'({1'b0, mod_field(words, layer)});
      end
    end
    cfg.noise_exp = qam1024 ? words.cfg3[11:8] : 4'd0;
    cfg.k = words.cfg0[21:16];
    cfg.group_size = words.cfg0[27:24];
    cfg.bit_order = words.cfg0[28];
    cfg.subcarriers = words.cfg1[11:0];
    cfg.symbols = words.cfg1[23:16];
    cfg.llr_scale = words.cfg2[7:0];
    cfg.llr_clip = words.cfg2[14:8];
    scale = prior_input ? prior_scale_ref(int'(words.cfg2[7:0])) : '0;
    cfg.prior_en = prior_input && words.cfg3[CFG3_PRIOR_EN];
    cfg.prior_rm = scale.rm;
    cfg.prior_rf = scale.rf;
    return cfg;
  endfunction

  // reasons for refusing a commit, integer arithmetic
  function automatic reasons_t commit_reasons(cfg_words_t words, int kmax, bit qam256, bit qam1024,
                                              bit soft_output, int llr_w, int groups_per_bank,
                                              int layers_max, bit prior_input = 1'b0);
    int layers;
    int antennas;
    int k;
    int group_size;
    int subcarriers;
    int symbols;
    int llr_clip;
    int noise_exp;
    reasons_t reasons;
    layers = int'(words.cfg0[3:0]);
    antennas = int'(words.cfg0[7:4]);
    k = int'(words.cfg0[21:16]);
    group_size = int'(words.cfg0[27:24]);
    subcarriers = int'(words.cfg1[11:0]);
    symbols = int'(words.cfg1[23:16]);
    llr_clip = int'(words.cfg2[14:8]);
    noise_exp = int'(words.cfg3[11:8]);
    reasons = '0;
    if (k == 0 || k > kmax) reasons |= ERR_K;
    if (layers == 0 || layers > layers_max || antennas == 0 || antennas > 8) begin
      reasons |= ERR_DIMENSIONS;
    end
    if (layers > antennas) reasons |= ERR_LAYERS_ANTENNAS;
    for (int layer = 0; layer < 8; layer++) begin
      if (layer < layers) begin
        if (!qam256 && !(qam1024 && words.cfg3[layer]) && mod_field(words, layer) == 2'd3) begin
          reasons |= ERR_QAM256;
        end
        if (!qam1024 && words.cfg3[layer]) reasons |= ERR_Q1024;
      end
    end
    if (group_size == 0 || group_size > 12) reasons |= ERR_GROUP_SIZE;
    if (subcarriers == 0 || symbols == 0) reasons |= ERR_SIZE_ZERO;
    if (longint'(subcarriers) > longint'(group_size) * longint'(groups_per_bank)) begin
      reasons |= ERR_GROUP_LIMIT;
    end
    if (soft_output && (llr_clip == 0 || llr_clip > (2 ** (llr_w - 1)) - 1))
      reasons |= ERR_LLR_CLIP;
    if (!qam1024 && noise_exp != 0) reasons |= ERR_NOISE_EXP;
    if (words.cfg3[CFG3_PRIOR_EN] && (!prior_input || words.cfg2[7:0] == 8'd0)) reasons |= ERR_PRIOR;
    return reasons;
  endfunction

  function automatic logic [31:0] build_word(int num_lanes, bit soft_output, bit qam256, int llr_w,
                                             int kmax, int groups_per_bank);
    logic [31:0] word;
    word = '0;
    word[1:0] = 2'(num_lanes);
    word[2] = soft_output;
    word[3] = qam256;
    word[7:4] = 4'(llr_w);
    word[15:8] = 8'(kmax);
    word[31:16] = (groups_per_bank == 65536) ? 16'h0 : 16'(groups_per_bank);
    return word;
  endfunction

  function automatic logic [31:0] build1_word(bit qam1024, int layers_max, bit prior_input = 1'b0);
    return {29'b0, prior_input, layers_max == 8, qam1024};
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

endpackage
