module anp_qr_ped_split
  import anp_pkg::*;
#(
    parameter  bit          QAM1024     = 1'b0,
    parameter  int unsigned LAYERS_MAX  = 4,
    localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX)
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

  /* verilator lint_off UNUSEDSIGNAL */
  logic               qr_ingest_ready;
  logic               qr_store_valid;
  logic               qr_store_bank;
  logic [GROUP_W-1:0] qr_store_group;
  grp_entry_t         qr_store_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_qr_mutant #(
      .QAM1024    (QAM1024),
      .PRIOR_INPUT(1'b1),
      .LAYERS_MAX (LAYERS_MAX)
  ) u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .ingest_qr_valid(ingest_qr_valid),
      .qr_ingest_ready(qr_ingest_ready),
      .ingest_qr_data (ingest_qr_data),
      .ingest_qr_beat (ingest_qr_beat),
      .ingest_qr_noise(ingest_qr_noise),
      .ingest_qr_tag  (ingest_qr_tag),
      .store_qr_desc  (store_qr_desc),
      .qr_store_valid (qr_store_valid),
      .qr_store_bank  (qr_store_bank),
      .qr_store_group (qr_store_group),
      .qr_store_entry (qr_store_entry)
  );

  // the split of the original, on the unit register of the mutant
  logic signed [7:0] unit;
  logic [PU_W-1:0] unit_original;

  assign unit          = u_mutant.g_prior.unit_q.unit;
  assign unit_original = (unit < 0) ? '0 : unit[PU_W-1:0];

  // The up-shift field is the only signal of the changed line. It equals the original's for
  // every value of the unit register, so the scaling stage, the column steps and the field
  // queue are left as black boxes, whose outputs are then free.
  a_ped_unit_equal :
  assert property (@(posedge clk) u_mutant.g_prior.push_fields.ped_unit == unit_original);

endmodule
