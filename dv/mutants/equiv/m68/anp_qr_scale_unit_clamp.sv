module anp_qr_scale_unit_clamp
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  int unsigned LAYERS_MAX  = 4,
    localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX),
    localparam int unsigned CTX_W       = step_ctx_width(1'b0, LAYERS_MAX) + PU_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ingest_qr_valid,
    input cplx16_t                   ingest_qr_data,
    input logic    [BEAT_PORT_W-1:0] ingest_qr_beat,
    input logic    [    NOISE_W-1:0] ingest_qr_noise,
    input mtag_t                     ingest_qr_tag,
    input desc_t   [  NUM_BANKS-1:0] store_qr_desc
);

  localparam int TERM_W = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                     qr_ingest_ready;
  logic                     scale_step_valid;
  logic [        ROW_W-1:0] scale_step_row;
  cplxa_t [LAYERS_MAX-1:0]  scale_step_data;
  logic [        CTX_W-1:0] scale_step_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_qr_scale_mutant #(
      .QAM1024   (1'b1),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .ingest_qr_valid (ingest_qr_valid),
      .qr_ingest_ready (qr_ingest_ready),
      .ingest_qr_data  (ingest_qr_data),
      .ingest_qr_beat  (ingest_qr_beat),
      .ingest_qr_noise (ingest_qr_noise),
      .ingest_qr_tag   (ingest_qr_tag),
      .store_qr_desc   (store_qr_desc),
      .scale_step_valid(scale_step_valid),
      .scale_step_row  (scale_step_row),
      .scale_step_data (scale_step_data),
      .scale_step_ctx  (scale_step_ctx)
  );

  // the clamp of the original, on the trial of the mutant
  logic signed [TERM_W-1:0] trial;
  logic        [  PU_W-1:0] unit_original;

  assign trial = u_mutant.g_ped_unit.unit_trial;

  always_comb begin
    if (trial < 0) begin
      unit_original = '0;
    end else if (trial > $signed(TERM_W'(PED_UNIT_MAX))) begin
      unit_original = PU_W'(PED_UNIT_MAX);
    end else begin
      unit_original = trial[PU_W-1:0];
    end
  end

  // the PED unit is the only signal of the changed block, and it agrees in every state, so the
  // mutant and the original are the same function of their registers and inputs
  a_unit_equal :
  assert property (@(posedge clk) u_mutant.ped_unit == unit_original);

endmodule
