module anp_qr
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter bit QAM1024 = QAM1024_DEF
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ingest_qr_valid,
    output logic                       qr_ingest_ready,
    input  cplx16_t                    ingest_qr_data,
    input  logic       [          4:0] ingest_qr_beat,
    input  logic       [  NOISE_W-1:0] ingest_qr_noise,
    input  mtag_t                      ingest_qr_tag,
    input  desc_t      [NUM_BANKS-1:0] store_qr_desc,
    output logic                       qr_store_valid,
    output logic                       qr_store_bank,
    output logic       [  GROUP_W-1:0] qr_store_group,
    output grp_entry_t                 qr_store_entry
);

  // stage 0 is the scaling, stages 1 to 4 the column steps
  logic step_valid[NUM_LAYERS+1];
  logic [ROW_W-1:0] step_row[NUM_LAYERS+1];
  row_t step_data[NUM_LAYERS+1];
  logic [step_ctx_width(QAM1024)-1:0] step_ctx[NUM_LAYERS+1];
  qr_res_all_t step_res[NUM_LAYERS+1];
  // without 1024-qam the ped unit of the scaling is not read
  /* verilator lint_off UNUSEDSIGNAL */
  qr_ctx_t scale_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  step_ctx_t scale_state;
  logic [PU_W-1:0] final_unit;

  anp_qr_scale #(
      .QAM1024(QAM1024)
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
    assign final_unit  = step_ctx[NUM_LAYERS][$bits(step_ctx_t)+:PU_W];
  end else begin : g_state
    assign step_ctx[0] = scale_state;
    assign final_unit  = '0;
  end

  assign step_res[0] = '0;

  for (genvar step = 0; step < NUM_LAYERS; step++) begin : g_step
    anp_qr_step #(
        .QAM1024(QAM1024),
        .STEP   (step)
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
  qr_res_all_t final_res;
  logic final_first;
  grp_entry_t entry;

  assign final_ctx   = step_ctx[NUM_LAYERS][$bits(step_ctx_t)-1:0];
  assign final_res   = step_res[NUM_LAYERS];
  assign final_first = step_valid[NUM_LAYERS] && (step_row[NUM_LAYERS] == '0);

  always_comb begin
    int pair;
    entry = '0;
    pair  = 0;
    for (int step = 0; step < NUM_LAYERS; step++) begin
      entry.qh[step]     = final_res[step].q;
      entry.r_diag[step] = final_res[step].r_diag;
      entry.perm[step]   = final_res[step].perm;
      entry.beta[step]   = final_res[step].beta;
      entry.rho[step]    = final_res[step].rho;
      for (int column = step + 1; column < NUM_LAYERS; column++) begin
        entry.r_off[pair] = final_res[step].r_layer[final_res[column].perm];
        pair++;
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
