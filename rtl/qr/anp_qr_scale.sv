module anp_qr_scale
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  bit          QAM1024     = QAM1024_DEF,
    parameter  int unsigned LAYERS_MAX  = LAYERS_MAX_DEF,
    localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX),
    localparam int unsigned CTX_W       = step_ctx_width(1'b0, LAYERS_MAX) + PU_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ingest_qr_valid,
    output logic                      qr_ingest_ready,
    input  cplx16_t                   ingest_qr_data,
    // the default build counts 32 beats a group and leaves the top bit at zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [BEAT_PORT_W-1:0] ingest_qr_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [    NOISE_W-1:0] ingest_qr_noise,
    input  mtag_t                     ingest_qr_tag,
    input  desc_t   [  NUM_BANKS-1:0] store_qr_desc,
    output logic                      scale_step_valid,
    output logic    [      ROW_W-1:0] scale_step_row,
    output cplxa_t  [ LAYERS_MAX-1:0] scale_step_data,
    output logic    [      CTX_W-1:0] scale_step_ctx
);

  localparam int unsigned NUM_ROWS = qr_rows(LAYERS_MAX);
  localparam int unsigned GROUP_BEATS = beats_per_group(LAYERS_MAX);
  localparam int unsigned BEAT_W = $clog2(GROUP_BEATS);
  localparam int unsigned LAYER_W = $clog2(LAYERS_MAX);
  localparam int unsigned COUNT_W = layer_count_width(LAYERS_MAX);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(GROUP_BEATS - 1);

  localparam int unsigned PROD_W = SAMPLE_W + 17;
  localparam int unsigned T_W = A24_W - 8;
  localparam int unsigned SQUARE_W = 2 * T_W - 1;
  localparam int unsigned SIGMA_W = 21;
  localparam int unsigned RADICAND_W = QAM1024 ? NOISE_W + 2 : NOISE_W;
  localparam int unsigned ROOT_W = RADICAND_W / 2 + 13;
  localparam int unsigned NOISE_BITLEN_W = $clog2(NOISE_W + 1);
  localparam int unsigned TERM_W = 8;
  localparam int unsigned NOISE_PROD_W = SIGMA_W + 16;
  localparam int unsigned NOISE_T_W = NOISE_ROW_W - 8;
  localparam int unsigned NOISE_SQUARE_W = 2 * NOISE_T_W;
  localparam int unsigned RAM_W = 2 * A24_W;
  localparam int unsigned RAM_DEPTH = 2 * NUM_ANT;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WIDE_W = A24_W + 8;
  localparam int unsigned SHIFT_W = 5;
  localparam logic signed [EXP_W-1:0] WEAK_EXPONENT = EXP_W'(13);

  if (!layers_max_valid(LAYERS_MAX)) begin : g_layers_max_check
    $error("anp_qr_scale: LAYERS_MAX must be 4 or 8");
  end

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    mtag_t tag;
    logic [COUNT_W-1:0] layers;
    logic signed [EXP_W-1:0] exponent;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [PU_W-1:0] ped_unit;
    logic [LAYERS_MAX-1:0] remaining;
    logic [LAYERS_MAX-1:0][NORM_W-1:0] nu;
    logic [LAYERS_MAX-1:0][BIAS_W-1:0] bias;
  } qr_ctx_t;

  function automatic logic signed [A_W-1:0] sat_a(input wide_t value);
    if (value > wide_t'((1 <<< (A_W - 1)) - 1)) begin
      return {1'b0, {(A_W - 1) {1'b1}}};
    end else if (value < -wide_t'(1 <<< (A_W - 1))) begin
      return {1'b1, {(A_W - 1) {1'b0}}};
    end
    return value[A_W-1:0];
  endfunction

  // codes above 256-QAM exist only in the 1024-QAM build
  function automatic mod_e layer_mod(input mod_e code);
    return QAM1024 ? code : mod_e'(code[MOD_W-1:0]);
  endfunction

  // beat input
  logic ready_q;
  logic beat_accept;
  logic group_start;
  logic in_valid_q;
  logic [BEAT_W-1:0] in_beat_q;
  cplx16_t in_data_q;

  assign qr_ingest_ready = ready_q;
  assign beat_accept = ingest_qr_valid && ready_q;
  assign group_start = beat_accept && (ingest_qr_beat == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      in_valid_q <= beat_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      in_beat_q <= ingest_qr_beat[BEAT_W-1:0];
      in_data_q <= ingest_qr_data;
    end
  end

  // group settings, descriptor of the tag's bank taken at beat 0
  // job id and slot are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t group_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic group_bank_q;
  mtag_t group_tag_q;
  logic [NOISE_W-1:0] group_noise_q;
  logic [COUNT_W-1:0] group_layers_q;
  logic [ANT_W-1:0] group_antennas_q;
  mod_e [LAYERS_MAX-1:0] group_mod_q;

  assign group_desc = store_qr_desc[ingest_qr_tag.bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_bank_q <= 1'b1;
    end else if (group_start) begin
      group_bank_q <= !group_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_start) begin
      group_tag_q      <= ingest_qr_tag;
      group_noise_q    <= ingest_qr_noise;
      group_layers_q   <= group_desc.cfg.layers[COUNT_W-1:0];
      group_antennas_q <= group_desc.cfg.antennas;
      group_mod_q      <= group_desc.cfg.modulation[LAYERS_MAX-1:0];
    end
  end

  // scale by the constellation constant
  logic [LAYER_W-1:0] in_layer;
  logic [2:0] in_antenna;
  logic in_used;
  logic signed [16:0] in_coef;
  logic signed [SAMPLE_W-1:0] in_re;
  logic signed [SAMPLE_W-1:0] in_im;
  logic prod_valid_q;
  logic [BEAT_W-1:0] prod_beat_q;
  logic prod_bank_q;
  logic signed [PROD_W-1:0] prod_re_q;
  logic signed [PROD_W-1:0] prod_im_q;

  assign in_layer = in_beat_q[BEAT_W-1:3];
  assign in_antenna = in_beat_q[2:0];
  assign in_used = (COUNT_W'(in_layer) < group_layers_q) && (ANT_W'(in_antenna) < group_antennas_q);
  assign in_coef = $signed({1'b0, norm_const(layer_mod(group_mod_q[in_layer]))});
  assign in_re = in_used ? in_data_q.re : '0;
  assign in_im = in_used ? in_data_q.im : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      prod_beat_q <= in_beat_q;
      prod_bank_q <= group_bank_q;
      prod_re_q   <= in_re * in_coef;
      prod_im_q   <= in_im * in_coef;
    end
  end

  // round to A24
  logic a24_valid_q;
  logic [BEAT_W-1:0] a24_beat_q;
  logic a24_bank_q;
  logic signed [A24_W-1:0] a24_re_q;
  logic signed [A24_W-1:0] a24_im_q;
  // the rounded product fits A24, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] prod_re_round;
  logic signed [PROD_W-1:0] prod_im_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod_re_round = (prod_re_q + PROD_W'(128)) >>> 8;
  assign prod_im_round = (prod_im_q + PROD_W'(128)) >>> 8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a24_valid_q <= 1'b0;
    end else begin
      a24_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      a24_beat_q <= prod_beat_q;
      a24_bank_q <= prod_bank_q;
      a24_re_q   <= prod_re_round[A24_W-1:0];
      a24_im_q   <= prod_im_round[A24_W-1:0];
    end
  end

  // channel store, one ram per layer
  logic [LAYERS_MAX-1:0] ram_write_en;
  logic [RAM_ADDR_W-1:0] ram_write_addr;
  logic ram_read_en;
  logic [RAM_ADDR_W-1:0] ram_read_addr;
  logic [RAM_W-1:0] ram_read_data[LAYERS_MAX];

  assign ram_write_addr = {a24_bank_q, a24_beat_q[2:0]};

  for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_ram
    assign ram_write_en[layer] = a24_valid_q && (a24_beat_q[BEAT_W-1:3] == LAYER_W'(layer));

    anp_ram_1r1w #(
        .WIDTH(RAM_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk       (clk),
        .write_en  (ram_write_en[layer]),
        .write_addr(ram_write_addr),
        .write_data({a24_im_q, a24_re_q}),
        .read_en   (ram_read_en),
        .read_addr (ram_read_addr),
        .read_data (ram_read_data[layer])
    );
  end

  // column power on A24 >> 8
  logic signed [T_W-1:0] t_re;
  logic signed [T_W-1:0] t_im;
  logic square_valid_q;
  logic [BEAT_W-1:0] square_beat_q;
  logic [SQUARE_W-1:0] square_re_q;
  logic [SQUARE_W-1:0] square_im_q;
  logic [POWER_W-1:0] power_sum;
  logic [POWER_W-1:0] power_acc_q;
  logic [LAYERS_MAX-1:0][POWER_W-1:0] power_data_q;
  logic power_last_q;
  logic square_nonzero_q;
  logic power_nonzero_q;

  assign t_re = a24_re_q[A24_W-1:8];
  assign t_im = a24_im_q[A24_W-1:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      power_last_q   <= 1'b0;
    end else begin
      square_valid_q <= a24_valid_q;
      power_last_q   <= square_valid_q && (square_beat_q == LAST_BEAT);
    end
  end

  always_ff @(posedge clk) begin
    if (a24_valid_q) begin
      square_beat_q <= a24_beat_q;
      square_re_q   <= SQUARE_W'(t_re * t_re);
      square_im_q   <= SQUARE_W'(t_im * t_im);
    end
  end

  // any nonzero a24 of the group. The flag is read only when every t is zero, so the low byte
  // of each component stands for the whole.
  always_ff @(posedge clk) begin
    if (a24_valid_q) begin
      square_nonzero_q <= (a24_re_q[7:0] != '0) || (a24_im_q[7:0] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      power_nonzero_q <= ((square_beat_q == '0) ? 1'b0 : power_nonzero_q) || square_nonzero_q;
    end
  end

  assign power_sum = ((square_beat_q[2:0] == 3'd0) ? '0 : power_acc_q)
      + POWER_W'(square_re_q) + POWER_W'(square_im_q);

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      power_acc_q <= power_sum;
      if (square_beat_q[2:0] == 3'd7) begin
        power_data_q[square_beat_q[BEAT_W-1:3]] <= power_sum;
      end
    end
  end

  // settings of the group in flight, taken with the last beat
  logic [COUNT_W-1:0] final_layers_q;
  mtag_t final_tag_q;
  logic final_bank_q;

  always_ff @(posedge clk) begin
    if (in_valid_q && (in_beat_q == LAST_BEAT)) begin
      final_layers_q <= group_layers_q;
      final_tag_q    <= group_tag_q;
      final_bank_q   <= group_bank_q;
    end
  end

  // noise rows and noise scale. Their results land at fixed offsets from beat 0,
  // before the group's last use and after the previous group's, so one copy is kept.
  logic sigma_valid;
  logic [SIGMA_W-1:0] sigma;
  logic noise_prod_valid_q;
  logic [LAYERS_MAX-1:0][NOISE_PROD_W-1:0] noise_prod_q;
  logic noise_row_valid_q;
  logic [LAYERS_MAX-1:0][NOISE_ROW_W-1:0] noise_row_q;
  logic [LAYERS_MAX-1:0][NOISE_SQUARE_W-1:0] noise_power_q;
  logic noise_nonzero_q;
  logic noise_start;

  assign noise_start = in_valid_q && (in_beat_q == '0);

  logic [RADICAND_W-1:0] radicand;
  logic root_valid;
  logic [ROOT_W-1:0] root;

  anp_qr_isqrt #(
      .IN_W     (RADICAND_W),
      .PAD_PAIRS(13)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (noise_start),
      .in_value (radicand),
      .out_valid(root_valid),
      .out_root (root)
  );

  // noise exponent, ISQRT(noise << (26 - NE)) as ISQRT((noise << NE[0]) << 26) >> ceil(NE / 2)
  // read only in the 1024-QAM build
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NEXP_W-1:0] group_noise_exp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  if (QAM1024) begin : g_noise_exp
    logic [NEXP_W-1:0] root_shift;
    logic sigma_valid_q;
    logic [SIGMA_W-1:0] sigma_q;

    always_ff @(posedge clk) begin
      if (group_start) begin
        group_noise_exp_q <= group_desc.cfg.noise_exp;
      end
    end

    assign radicand   = RADICAND_W'(group_noise_q) << group_noise_exp_q[0];
    assign root_shift = (group_noise_exp_q >> 1) + NEXP_W'(group_noise_exp_q[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sigma_valid_q <= 1'b0;
      end else begin
        sigma_valid_q <= root_valid;
      end
    end

    // the shifted root is below 2^21 for every NE
    always_ff @(posedge clk) begin
      if (root_valid) begin
        sigma_q <= SIGMA_W'(root >> root_shift);
      end
    end

    assign sigma_valid = sigma_valid_q;
    assign sigma       = sigma_q;
  end else begin : g_no_noise_exp
    assign group_noise_exp_q = '0;
    assign radicand          = group_noise_q;
    assign sigma_valid       = root_valid;
    assign sigma             = root;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_prod_valid_q <= 1'b0;
      noise_row_valid_q  <= 1'b0;
    end else begin
      noise_prod_valid_q <= sigma_valid;
      noise_row_valid_q  <= noise_prod_valid_q;
    end
  end

  for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_noise
    // the rounded noise row fits 22 bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NOISE_PROD_W-1:0] row_round;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NOISE_T_W-1:0] noise_t;

    assign row_round = (noise_prod_q[layer] + NOISE_PROD_W'(1 << 15)) >> 16;
    assign noise_t   = noise_row_q[layer][NOISE_ROW_W-1:8];

    always_ff @(posedge clk) begin
      if (sigma_valid) begin
        noise_prod_q[layer] <= (COUNT_W'(layer) < group_layers_q) ?
            sigma * norm_const(layer_mod(group_mod_q[layer])) : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (noise_prod_valid_q) begin
        noise_row_q[layer] <= row_round[NOISE_ROW_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (noise_row_valid_q) begin
        noise_power_q[layer] <= noise_t * noise_t;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (noise_row_valid_q) begin
      noise_nonzero_q <= 1'b0;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        if (noise_row_q[layer][7:0] != '0) begin
          noise_nonzero_q <= 1'b1;
        end
      end
    end
  end

  logic ns_valid;
  logic [Y_W-1:0] ns_y;
  logic signed [S_W-1:0] ns_shift;
  // the low half is dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*Y_W-1:0] ns_square_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // the 1024-QAM build takes the shift into its own exponent term instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [S_W-1:0] ns_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ns_zero_q;
  logic [NSM_W-1:0] ns_mant;

  anp_qr_rsqrt #(
      .X_W(NOISE_W)
  ) u_noise_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (noise_start),
      .in_x     (group_noise_q),
      .out_valid(ns_valid),
      .out_y    (ns_y),
      .out_s    (ns_shift)
  );

  always_ff @(posedge clk) begin
    if (ns_valid) begin
      ns_square_q <= ns_y * ns_y;
      ns_shift_q  <= ns_shift;
      ns_zero_q   <= (group_noise_q == '0);
    end
  end

  assign ns_mant = (ns_square_q[2*Y_W-1:16] > (2*Y_W-16)'(16'hffff))
      ? 16'hffff : ns_square_q[31:16];

  // exponent from the largest column power
  logic sum_valid_q;
  logic [LAYERS_MAX-1:0][POWER_W-1:0] power_total_q;
  logic max_pair_valid_q;
  logic max_last_valid;
  logic [LAYERS_MAX/2-1:0][POWER_W-1:0] power_pair_q;
  logic max_valid_q;
  logic [POWER_W-1:0] power_max_q;
  logic group_nonzero_q;
  logic [5:0] power_bitlen;
  logic signed [EXP_W-1:0] exponent;
  logic [NSE_W-1:0] ns_exp_fine;
  logic [NSE_W-1:0] ns_exp;
  logic [PU_W-1:0] ped_unit;
  logic emit_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q      <= 1'b0;
      max_pair_valid_q <= 1'b0;
      max_valid_q      <= 1'b0;
      emit_start_q     <= 1'b0;
    end else begin
      sum_valid_q      <= power_last_q;
      max_pair_valid_q <= sum_valid_q;
      max_valid_q      <= max_last_valid;
      emit_start_q     <= max_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (power_last_q) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        power_total_q[layer] <= power_data_q[layer] + POWER_W'(noise_power_q[layer]);
      end
      // held for the exponent stages, as the next group comes a group of beats later
      group_nonzero_q <= power_nonzero_q || noise_nonzero_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      for (int pair = 0; pair < LAYERS_MAX / 2; pair++) begin
        power_pair_q[pair] <= (power_total_q[2*pair+1] > power_total_q[2*pair])
            ? power_total_q[2*pair+1] : power_total_q[2*pair];
      end
    end
  end

  // the 8-layer build compares the pair maxima in two stages
  if (LAYERS_MAX > NUM_LAYERS) begin : g_max_tree
    logic max_half_valid_q;
    logic [1:0][POWER_W-1:0] power_half_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        max_half_valid_q <= 1'b0;
      end else begin
        max_half_valid_q <= max_pair_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (max_pair_valid_q) begin
        for (int half = 0; half < 2; half++) begin
          power_half_q[half] <= (power_pair_q[2*half+1] > power_pair_q[2*half])
              ? power_pair_q[2*half+1] : power_pair_q[2*half];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (max_half_valid_q) begin
        power_max_q <= (power_half_q[1] > power_half_q[0]) ? power_half_q[1] : power_half_q[0];
      end
    end

    assign max_last_valid = max_half_valid_q;
  end else begin : g_max_pair
    always_ff @(posedge clk) begin
      if (max_pair_valid_q) begin
        power_max_q <= (power_pair_q[1] > power_pair_q[0]) ? power_pair_q[1] : power_pair_q[0];
      end
    end

    assign max_last_valid = max_pair_valid_q;
  end

  always_comb begin
    power_bitlen = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (power_max_q[bit_index]) begin
        power_bitlen = 6'(bit_index + 1);
      end
    end
  end

  // a weak matrix, nonzero in a24 with every t zero, takes the largest exponent
  always_comb begin
    if (power_bitlen != '0) begin
      exponent = EXP_W'((8'sd28 - $signed({2'b00, power_bitlen})) >>> 1);
    end else if (group_nonzero_q) begin
      exponent = WEAK_EXPONENT;
    end else begin
      exponent = '0;
    end
  end

  if (QAM1024) begin : g_ped_unit
    logic [NOISE_BITLEN_W-1:0] noise_bitlen;
    logic signed [TERM_W-1:0] unit_base_q;
    logic signed [TERM_W-1:0] exp_base_q;
    logic signed [TERM_W-1:0] unit_trial;

    always_comb begin
      noise_bitlen = '0;
      for (int bit_index = 0; bit_index < NOISE_W; bit_index++) begin
        if (group_noise_q[bit_index]) begin
          noise_bitlen = NOISE_BITLEN_W'(bit_index + 1);
        end
      end
    end

    // the noise terms are taken while the group's noise is still held
    always_ff @(posedge clk) begin
      if (ns_valid) begin
        unit_base_q <= TERM_W'(11) + TERM_W'(group_noise_exp_q) - TERM_W'(noise_bitlen);
        exp_base_q  <= TERM_W'(41) - TERM_W'(ns_shift <<< 1) - TERM_W'(group_noise_exp_q);
      end
    end

    // p = min(15, max(0, 11 + NE - bitlen(noise) - 2g)), E = 41 + 2g - 2s - NE + p
    assign unit_trial = unit_base_q - TERM_W'(exponent <<< 1);

    always_comb begin
      if (unit_trial < 0) begin
        ped_unit = '0;
      end else if (unit_trial > $signed(TERM_W'(PED_UNIT_MAX))) begin
        ped_unit = PU_W'(PED_UNIT_MAX);
      end else begin
        ped_unit = unit_trial[PU_W-1:0];
      end
    end

    assign ns_exp_fine = NSE_W'(exp_base_q + TERM_W'(exponent <<< 1) + TERM_W'(ped_unit));
  end else begin : g_no_ped_unit
    assign ped_unit = '0;
    assign ns_exp_fine = NSE_W'(8'sd41 + 8'(exponent <<< 1) - 8'(ns_shift_q <<< 1));
  end

  // a job of 5 to 8 layers has a ped lsb one bit coarser, which the noise scale takes out
  if (LAYERS_MAX > NUM_LAYERS) begin : g_coarse
    assign ns_exp = ns_exp_fine - NSE_W'(final_layers_q > COUNT_W'(NUM_LAYERS));
  end else begin : g_fine
    assign ns_exp = ns_exp_fine;
  end

  qr_ctx_t ctx_q;

  always_ff @(posedge clk) begin
    if (max_valid_q) begin
      ctx_q.tag       <= final_tag_q;
      ctx_q.layers    <= final_layers_q;
      ctx_q.exponent  <= exponent;
      ctx_q.ns_mant   <= ns_zero_q ? 16'hffff : ns_mant;
      ctx_q.ns_exp    <= ns_zero_q ? '0 : ns_exp;
      ctx_q.ped_unit  <= ns_zero_q ? '0 : ped_unit;
      ctx_q.remaining <= LAYERS_MAX'((1 << final_layers_q) - 1);
      ctx_q.nu        <= '0;
      ctx_q.bias      <= '0;
    end
  end

  assign scale_step_ctx = ctx_q;

  // noise rows as the rows out read them. With 16 rows the last noise rows leave after the
  // next group has formed its own, so the 8-layer build reads a copy taken with the last beat.
  logic [LAYERS_MAX-1:0][NOISE_ROW_W-1:0] emit_noise_row;

  if (LAYERS_MAX > NUM_LAYERS) begin : g_noise_hold
    logic [LAYERS_MAX-1:0][NOISE_ROW_W-1:0] noise_hold_q;

    always_ff @(posedge clk) begin
      if (power_last_q) begin
        noise_hold_q <= noise_row_q;
      end
    end

    assign emit_noise_row = noise_hold_q;
  end else begin : g_noise_direct
    assign emit_noise_row = noise_row_q;
  end

  // rows out, shifted by the exponent
  logic emit_active_q;
  logic [ROW_W-1:0] emit_row_q;
  logic [SHIFT_W-1:0] emit_shift_q;
  logic fetch_valid_q;
  logic [ROW_W-1:0] fetch_row_q;
  logic round_valid_q;
  logic [ROW_W-1:0] round_row_q;
  logic [SHIFT_W-1:0] round_shift_q;
  logic signed [LAYERS_MAX-1:0][1:0][WIDE_W-1:0] round_sum_q;
  logic signed [WIDE_W-1:0] emit_half;

  assign ram_read_en   = emit_active_q && (emit_row_q < ROW_W'(NUM_ANT));
  assign ram_read_addr = {final_bank_q, emit_row_q[2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_active_q <= 1'b0;
      emit_row_q    <= '0;
      fetch_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
    end else begin
      if (emit_start_q) begin
        emit_active_q <= 1'b1;
        emit_row_q    <= '0;
      end else if (emit_active_q) begin
        emit_active_q <= (emit_row_q != ROW_W'(NUM_ROWS - 1));
        emit_row_q    <= emit_row_q + 1'b1;
      end
      fetch_valid_q <= emit_active_q;
      round_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_start_q) begin
      emit_shift_q <= SHIFT_W'(5'sd13 - ctx_q.exponent);
    end
  end

  always_ff @(posedge clk) begin
    if (emit_active_q) begin
      fetch_row_q <= emit_row_q;
    end
  end

  // g >= 6 shifts left exactly, since the half added lies below the zeros
  assign emit_half = (emit_shift_q == '0) ? '0 : WIDE_W'(1) <<< (emit_shift_q - 1'b1);

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      round_row_q   <= fetch_row_q;
      round_shift_q <= emit_shift_q;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        logic signed [A24_W-1:0] raw_re;
        logic signed [A24_W-1:0] raw_im;
        if (fetch_row_q < ROW_W'(NUM_ANT)) begin
          raw_re = ram_read_data[layer][A24_W-1:0];
          raw_im = ram_read_data[layer][RAM_W-1:A24_W];
        end else begin
          raw_re = (fetch_row_q == ROW_W'(NUM_ANT + layer)) ? A24_W'(emit_noise_row[layer]) : '0;
          raw_im = '0;
        end
        round_sum_q[layer][0] <= (WIDE_W'(raw_re) <<< 7) + emit_half;
        round_sum_q[layer][1] <= (WIDE_W'(raw_im) <<< 7) + emit_half;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_step_valid <= 1'b0;
    end else begin
      scale_step_valid <= round_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid_q) begin
      scale_step_row <= round_row_q;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        scale_step_data[layer].re <= sat_a($signed(round_sum_q[layer][0]) >>> round_shift_q);
        scale_step_data[layer].im <= sat_a($signed(round_sum_q[layer][1]) >>> round_shift_q);
      end
    end
  end

endmodule
