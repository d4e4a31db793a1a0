module anp_qr
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  bit          QAM1024     = QAM1024_DEF,
    parameter  bit          PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter  int unsigned LAYERS_MAX  = LAYERS_MAX_DEF,
    localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ingest_qr_valid,
    output logic                         qr_ingest_ready,
    input  cplx16_t                      ingest_qr_data,
    input  logic       [BEAT_PORT_W-1:0] ingest_qr_beat,
    input  logic       [    NOISE_W-1:0] ingest_qr_noise,
    input  mtag_t                        ingest_qr_tag,
    input  desc_t      [  NUM_BANKS-1:0] store_qr_desc,
    output logic                         qr_store_valid,
    output logic                         qr_store_bank,
    output logic       [    GROUP_W-1:0] qr_store_group,
    output grp_entry_t                   qr_store_entry
);

  localparam int unsigned CTX_W = step_ctx_width(QAM1024, LAYERS_MAX);
  localparam int unsigned RES_W = step_res_width(LAYERS_MAX);
  localparam int unsigned PERM_BITS = perm_width(LAYERS_MAX);

  if (!layers_max_valid(LAYERS_MAX)) begin : g_layers_max_check
    $error("anp_qr: LAYERS_MAX must be 4 or 8");
  end

  typedef struct packed {
    mtag_t tag;
    logic [layer_count_width(LAYERS_MAX)-1:0] layers;
    logic signed [EXP_W-1:0] exponent;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [LAYERS_MAX-1:0] remaining;
    logic [LAYERS_MAX-1:0][NORM_W-1:0] nu;
    logic [LAYERS_MAX-1:0][BIAS_W-1:0] bias;
  } step_ctx_t;

  typedef struct packed {
    mtag_t tag;
    logic [layer_count_width(LAYERS_MAX)-1:0] layers;
    logic signed [EXP_W-1:0] exponent;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [PU_W-1:0] ped_unit;
    logic [LAYERS_MAX-1:0] remaining;
    logic [LAYERS_MAX-1:0][NORM_W-1:0] nu;
    logic [LAYERS_MAX-1:0][BIAS_W-1:0] bias;
  } qr_ctx_t;

  typedef struct packed {
    cplx16_t [NUM_ANT-1:0] q;
    logic [R_W-1:0] r_diag;
    cplx16_t [LAYERS_MAX-1:0] r_layer;
    logic [PERM_BITS-1:0] perm;
    logic [BETA_W-1:0] beta;
    logic [RHO_W-1:0] rho;
  } qr_res_t;

  // stage 0 is the scaling, stages 1 to LAYERS_MAX the column steps
  logic step_valid[LAYERS_MAX+1];
  logic [ROW_W-1:0] step_row[LAYERS_MAX+1];
  cplxa_t [LAYERS_MAX-1:0] step_data[LAYERS_MAX+1];
  logic [CTX_W-1:0] step_ctx[LAYERS_MAX+1];
  logic [LAYERS_MAX-1:0][RES_W-1:0] step_res[LAYERS_MAX+1];
  // without 1024-qam the ped unit of the scaling is not read
  /* verilator lint_off UNUSEDSIGNAL */
  qr_ctx_t scale_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  step_ctx_t scale_state;
  logic [PU_W-1:0] final_unit;

  anp_qr_scale #(
      .QAM1024   (QAM1024),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_scale (
      .clk             (clk),
      .rst_n           (rst_n),
      .ingest_qr_valid (ingest_qr_valid),
      .qr_ingest_ready (qr_ingest_ready),
      .ingest_qr_data  (ingest_qr_data),
      .ingest_qr_beat  (ingest_qr_beat),
      .ingest_qr_noise (ingest_qr_noise),
      .ingest_qr_tag   (ingest_qr_tag),
      .store_qr_desc   (store_qr_desc),
      .scale_step_valid(step_valid[0]),
      .scale_step_row  (step_row[0]),
      .scale_step_data (step_data[0]),
      .scale_step_ctx  (scale_ctx)
  );

  // the ped unit rides on top of the step state with 1024-qam
  always_comb begin
    scale_state.tag       = scale_ctx.tag;
    scale_state.layers    = scale_ctx.layers;
    scale_state.exponent  = scale_ctx.exponent;
    scale_state.ns_mant   = scale_ctx.ns_mant;
    scale_state.ns_exp    = scale_ctx.ns_exp;
    scale_state.remaining = scale_ctx.remaining;
    scale_state.nu        = scale_ctx.nu;
    scale_state.bias      = scale_ctx.bias;
  end

  if (QAM1024) begin : g_unit
    assign step_ctx[0] = {scale_ctx.ped_unit, scale_state};
    assign final_unit  = step_ctx[LAYERS_MAX][$bits(step_ctx_t)+:PU_W];
  end else begin : g_state
    assign step_ctx[0] = scale_state;
    assign final_unit  = '0;
  end

  assign step_res[0] = '0;

  for (genvar step = 0; step < LAYERS_MAX; step++) begin : g_step
    anp_qr_step #(
        .QAM1024   (QAM1024),
        .LAYERS_MAX(LAYERS_MAX),
        .STEP      (step)
    ) u_step (
        .clk            (clk),
        .rst_n          (rst_n),
        .prev_step_valid(step_valid[step]),
        .prev_step_row  (step_row[step]),
        .prev_step_data (step_data[step]),
        .prev_step_ctx  (step_ctx[step]),
        .prev_step_res  (step_res[step]),
        .step_next_valid(step_valid[step+1]),
        .step_next_row  (step_row[step+1]),
        .step_next_data (step_data[step+1]),
        .step_next_ctx  (step_ctx[step+1]),
        .step_next_res  (step_res[step+1])
    );
  end

  // entry out with the last step's first row, r in step order
  // norms, bias terms and the layer set end with the last step
  /* verilator lint_off UNUSEDSIGNAL */
  step_ctx_t final_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  qr_res_t [LAYERS_MAX-1:0] final_res;
  logic final_first;
  // prior fifo head, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic prior_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  grp_entry_t entry_build;
  grp_entry_t entry;

  assign final_ctx   = step_ctx[LAYERS_MAX][$bits(step_ctx_t)-1:0];
  assign final_res   = step_res[LAYERS_MAX];
  assign final_first = step_valid[LAYERS_MAX] && (step_row[LAYERS_MAX] == '0);

  always_comb begin
    entry_build = '0;
    for (int step = 0; step < LAYERS_MAX; step++) begin
      entry_build.qh[step]     = final_res[step].q;
      entry_build.r_diag[step] = final_res[step].r_diag;
      entry_build.perm[step]   = PERM_W'(final_res[step].perm);
      entry_build.beta[step]   = final_res[step].beta;
      entry_build.rho[step]    = final_res[step].rho;
      for (int column = step + 1; column < LAYERS_MAX; column++) begin
        entry_build.r_off[offdiag_index(step, column, LAYERS_MAX)] =
            final_res[step].r_layer[final_res[column].perm];
      end
    end
    entry_build.ns_mant  = final_ctx.ns_mant;
    entry_build.ns_exp   = final_ctx.ns_exp;
    entry_build.exponent = final_ctx.exponent;
    entry_build.ped_unit = final_unit;
  end

  if (PRIOR_INPUT) begin : g_prior
    localparam int unsigned GROUP_BEATS = beats_per_group(LAYERS_MAX);
    localparam int unsigned X_W = NOISE_W + RM_W - 1;
    localparam int unsigned X_BITLEN_W = $clog2(X_W + 1);
    localparam int unsigned NOISE_BITLEN_W = $clog2(NOISE_W + 1);
    localparam int unsigned TERM_W = 8;
    localparam int unsigned SHIFT_W = 5;
    localparam int unsigned PRIOR_DEPTH = 8;
    // noise scale mantissa of RSQRT(1)
    localparam logic [NSM_W-1:0] FLOOR_MANT = 16'hfffe;
    localparam logic signed [TERM_W-1:0] P_MIN = -TERM_W'(PED_DOWN_MAX);
    localparam logic signed [TERM_W-1:0] P_MAX = TERM_W'(PED_UNIT_MAX);

    typedef struct packed {
      logic prior_en;
      logic noise_zero;
      logic [X_W-1:0] x;
      logic signed [TERM_W-1:0] weight_exp;
      logic signed [TERM_W-1:0] exp_base;
    } group_terms_t;

    typedef struct packed {
      logic prior_en;
      logic noise_zero;
      logic [X_W-1:0] x;
      logic signed [TERM_W-1:0] unit_base;
      logic signed [TERM_W-1:0] shift_base;
      logic signed [TERM_W-1:0] exp_base;
    } closed_terms_t;

    typedef struct packed {
      logic prior_en;
      logic noise_zero;
      logic [X_W-1:0] x;
      logic signed [TERM_W-1:0] unit;
      logic signed [TERM_W-1:0] weight_shift;
      logic [NSE_W-1:0] ns_exp;
    } unit_terms_t;

    typedef struct packed {
      logic prior_en;
      logic noise_zero;
      logic [PU_W-1:0] ped_unit;
      logic [PD_W-1:0] ped_down;
      logic [NSE_W-1:0] ns_exp;
      logic [WM_W-1:0] prior_wm;
    } prior_fields_t;

    // group fields at beat 0
    logic beat_accept;
    logic group_start;
    logic group_end;
    logic terms_valid_q;
    logic group_prior_q;
    logic [NOISE_W-1:0] group_noise_q;
    logic [RM_W-1:0] group_rm_q;
    logic [RF_W-1:0] group_rf_q;
    logic [NEXP_W-1:0] group_noise_exp_q;
    logic group_coarse_q;
    // job id, slot and the other job fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    desc_t group_desc;
    /* verilator lint_on UNUSEDSIGNAL */

    assign beat_accept = ingest_qr_valid && qr_ingest_ready;
    assign group_start = beat_accept && (ingest_qr_beat == '0);
    assign group_end   = beat_accept && (ingest_qr_beat == BEAT_PORT_W'(GROUP_BEATS - 1));
    assign group_desc  = store_qr_desc[ingest_qr_tag.bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        terms_valid_q <= 1'b0;
      end else begin
        terms_valid_q <= group_start;
      end
    end

    always_ff @(posedge clk) begin
      if (group_start) begin
        group_prior_q <= group_desc.cfg.prior_en;
        group_noise_q <= ingest_qr_noise;
        group_rm_q <= group_desc.cfg.prior_rm;
        group_rf_q <= group_desc.cfg.prior_rf;
        group_noise_exp_q <= QAM1024 ? group_desc.cfg.noise_exp : '0;
        group_coarse_q    <= (LAYERS_MAX > NUM_LAYERS) && (group_desc.cfg.layers > LAYERS_W'(NUM_LAYERS));
      end
    end

    // terms that do not need the exponent, X = n' rm with the noise floor n' = max(n, 1)
    logic [NOISE_W-1:0] floor_noise;
    logic [NOISE_BITLEN_W-1:0] noise_bitlen;
    logic signed [TERM_W-1:0] rsqrt_shift;
    group_terms_t terms_q;

    assign floor_noise = (group_noise_q == '0) ? NOISE_W'(1) : group_noise_q;

    always_comb begin
      noise_bitlen = '0;
      for (int bit_index = 0; bit_index < NOISE_W; bit_index++) begin
        if (floor_noise[bit_index]) begin
          noise_bitlen = NOISE_BITLEN_W'(bit_index + 1);
        end
      end
    end

    // s of RSQRT(n'), and 2g - k = NE + c + f + 10
    assign rsqrt_shift = (TERM_W'(34) - TERM_W'(noise_bitlen)) >>> 1;

    always_ff @(posedge clk) begin
      if (terms_valid_q) begin
        terms_q.prior_en <= group_prior_q;
        terms_q.noise_zero <= (group_noise_q == '0);
        terms_q.x <= X_W'(floor_noise * group_rm_q);
        terms_q.weight_exp <= TERM_W'(group_noise_exp_q) + TERM_W'(group_coarse_q)
            + TERM_W'(group_rf_q) + TERM_W'(10);
        terms_q.exp_base   <= TERM_W'(41) - (rsqrt_shift <<< 1) - TERM_W'(group_noise_exp_q)
            - TERM_W'(group_coarse_q);
      end
    end

    // taken with the last beat, held until the next group's
    // the scaling hands this group on before that beat
    logic [X_BITLEN_W-1:0] x_bitlen;
    closed_terms_t closed_q;

    always_comb begin
      x_bitlen = '0;
      for (int bit_index = 0; bit_index < X_W; bit_index++) begin
        if (terms_q.x[bit_index]) begin
          x_bitlen = X_BITLEN_W'(bit_index + 1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (group_end) begin
        closed_q.prior_en   <= terms_q.prior_en;
        closed_q.noise_zero <= terms_q.noise_zero;
        closed_q.x          <= terms_q.x;
        closed_q.unit_base  <= TERM_W'(3) - TERM_W'(x_bitlen) + terms_q.weight_exp;
        closed_q.shift_base <= TERM_W'(5) - terms_q.weight_exp;
        closed_q.exp_base   <= terms_q.exp_base;
      end
    end

    // p = min(15, max(-16, 3 - bitlen(X) - k)), h = k + p + 5, E = max(0, 41 + 2g - 2s - NE + p - c)
    // from the exponent that the scaling hands to the first column step
    logic handoff;
    logic unit_valid_q;
    logic signed [TERM_W-1:0] double_exp;
    logic signed [TERM_W-1:0] unit_trial;
    logic signed [TERM_W-1:0] unit;
    logic signed [TERM_W-1:0] scale_exp;
    unit_terms_t unit_q;

    assign handoff    = step_valid[0] && (step_row[0] == '0);
    assign double_exp = TERM_W'(scale_ctx.exponent) <<< 1;
    assign unit_trial = closed_q.unit_base - double_exp;
    assign unit       = (unit_trial < P_MIN) ? P_MIN : ((unit_trial > P_MAX) ? P_MAX : unit_trial);
    assign scale_exp  = closed_q.exp_base + double_exp + unit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unit_valid_q <= 1'b0;
      end else begin
        unit_valid_q <= handoff;
      end
    end

    always_ff @(posedge clk) begin
      if (handoff) begin
        unit_q.prior_en     <= closed_q.prior_en;
        unit_q.noise_zero   <= closed_q.noise_zero;
        unit_q.x            <= closed_q.x;
        unit_q.unit         <= unit;
        unit_q.weight_shift <= double_exp + closed_q.shift_base + unit;
        unit_q.ns_exp       <= (scale_exp < 0) ? '0 : scale_exp[NSE_W-1:0];
      end
    end

    // wm = usat_12(x << h), or usat_12(rnd(x, -h)) as ((x >> (-h - 1)) + 1) halved
    // h lies in -22 to 4 for every noise, LLR_SCALE, exponent, NOISE_EXP and layer count
    logic [2:0] left_shift;
    logic [SHIFT_W-1:0] right_shift;
    logic [X_W+4:0] shifted_left;
    logic [X_W-1:0] shifted_right;
    logic [WM_W+1:0] rounded;
    logic [WM_W-1:0] weight;
    prior_fields_t push_fields;

    assign left_shift    = unit_q.weight_shift[2:0];
    assign right_shift   = SHIFT_W'(-unit_q.weight_shift - TERM_W'(1));
    assign shifted_left  = (X_W + 5)'(unit_q.x) << left_shift;
    assign shifted_right = unit_q.x >> right_shift;
    assign rounded       = (WM_W + 2)'(shifted_right[WM_W:0]) + (WM_W + 2)'(1);

    always_comb begin
      if (unit_q.weight_shift >= 0) begin
        weight = (shifted_left > (X_W + 5)'((1 << WM_W) - 1)) ? '1 : shifted_left[WM_W-1:0];
      end else if (shifted_right > X_W'((1 << (WM_W + 1)) - 1)) begin
        weight = '1;
      end else begin
        weight = rounded[WM_W+1] ? '1 : rounded[WM_W:1];
      end
    end

    assign push_fields.prior_en   = unit_q.prior_en;
    assign push_fields.noise_zero = unit_q.noise_zero;
    assign push_fields.ped_unit   = (unit_q.unit < 0) ? '0 : unit_q.unit[PU_W-1:0];
    assign push_fields.ped_down   = (unit_q.unit < 0) ? PD_W'(-unit_q.unit) : '0;
    assign push_fields.ns_exp     = unit_q.ns_exp;
    assign push_fields.prior_wm   = weight;

    // fields wait for the group's entry, in group order
    // at full rate 7 groups sit between the two in the 8-layer build, 6 with 4 layers
    /* verilator lint_off UNUSEDSIGNAL */
    logic prior_push_ready;
    logic prior_pop_valid;
    logic [$clog2(PRIOR_DEPTH+1)-1:0] prior_count;
    /* verilator lint_on UNUSEDSIGNAL */
    prior_fields_t head;

    anp_fifo #(
        .WIDTH($bits(prior_fields_t)),
        .DEPTH(PRIOR_DEPTH)
    ) u_prior_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(unit_valid_q),
        .push_ready(prior_push_ready),
        .push_data (push_fields),
        .pop_valid (prior_pop_valid),
        .pop_ready (final_first),
        .pop_data  (head),
        .count     (prior_count)
    );

    assign prior_head_valid = prior_pop_valid;

    always_comb begin
      entry = entry_build;
      if (prior_pop_valid && head.prior_en) begin
        entry.ns_mant  = head.noise_zero ? FLOOR_MANT : final_ctx.ns_mant;
        entry.ns_exp   = head.ns_exp;
        entry.ped_unit = head.ped_unit;
        entry.ped_down = head.ped_down;
        entry.prior_wm = head.prior_wm;
      end
    end
  end else begin : g_build
    assign entry = entry_build;
    assign prior_head_valid = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_store_valid <= 1'b0;
      qr_store_bank  <= 1'b0;
      qr_store_group <= '0;
      qr_store_entry <= '0;
    end else begin
      qr_store_valid <= final_first;
      if (final_first) begin
        qr_store_bank  <= final_ctx.tag.bank;
        qr_store_group <= final_ctx.tag.group;
        qr_store_entry <= entry;
      end
    end
  end

endmodule
