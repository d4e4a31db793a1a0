module anp_qr
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  bit          QAM1024     = QAM1024_DEF,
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
  grp_entry_t entry;

  assign final_ctx   = step_ctx[LAYERS_MAX][$bits(step_ctx_t)-1:0];
  assign final_res   = step_res[LAYERS_MAX];
  assign final_first = step_valid[LAYERS_MAX] && (step_row[LAYERS_MAX] == '0);

  always_comb begin
    entry = '0;
    for (int step = 0; step < LAYERS_MAX; step++) begin
      entry.qh[step]     = final_res[step].q;
      entry.r_diag[step] = final_res[step].r_diag;
      entry.perm[step]   = PERM_W'(final_res[step].perm);
      entry.beta[step]   = final_res[step].beta;
      entry.rho[step]    = final_res[step].rho;
      for (int column = step + 1; column < LAYERS_MAX; column++) begin
        entry.r_off[offdiag_index(step, column, LAYERS_MAX)] =
            final_res[step].r_layer[final_res[column].perm];
      end
    end
    entry.ns_mant  = final_ctx.ns_mant;
    entry.ns_exp   = final_ctx.ns_exp;
    entry.exponent = final_ctx.exponent;
    entry.ped_unit = final_unit;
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
