module anp_llr_soft_framed
  import anp_pkg::*;
#(
    parameter int unsigned MAG_W   = LLR_W_DEF - 1,
    parameter int unsigned SCALE_W = NSM_W + LLR_SCALE_W,
    parameter int unsigned SIDE_W  = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              gen_soft_valid,
    input  logic                              gen_soft_first,
    input  logic                              gen_soft_last,
    input  logic [         1:0][NUM_BITS-1:0] gen_soft_differ,
    input  logic [         1:0][   PED_W-1:0] gen_soft_delta,
    input  logic [ SCALE_W-1:0]               gen_soft_scale,
    input  logic [   NSE_W-1:0]               gen_soft_exp,
    input  logic [   MAG_W-1:0]               gen_soft_clip,
    input  logic [  SIDE_W-1:0]               gen_soft_side,
    output logic                              soft_gen_valid,
    output logic [  SIDE_W-1:0]               soft_gen_side,
    output logic [NUM_BITS-1:0][   MAG_W-1:0] soft_gen_mag,
    output logic [NUM_BITS-1:0]               soft_gen_clipped
);

  // every vector opens with a first pair, the first one after reset included
  logic started_q;
  logic first_framed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (gen_soft_valid) begin
      started_q <= 1'b1;
    end
  end

  assign first_framed = gen_soft_first || !started_q;

  logic                           done_valid;
  logic [  SIDE_W-1:0]            done_side;
  logic [NUM_BITS-1:0][MAG_W-1:0] done_mag;
  logic [NUM_BITS-1:0]            done_clipped;

  anp_llr_soft #(
      .MAG_W  (MAG_W),
      .SCALE_W(SCALE_W),
      .SIDE_W (SIDE_W)
  ) u_soft (
      .clk             (clk),
      .rst_n           (rst_n),
      .gen_soft_valid  (gen_soft_valid),
      .gen_soft_first  (first_framed),
      .gen_soft_last   (gen_soft_last),
      .gen_soft_differ (gen_soft_differ),
      .gen_soft_delta  (gen_soft_delta),
      .gen_soft_scale  (gen_soft_scale),
      .gen_soft_exp    (gen_soft_exp),
      .gen_soft_clip   (gen_soft_clip),
      .gen_soft_side   (gen_soft_side),
      .soft_gen_valid  (done_valid),
      .soft_gen_side   (done_side),
      .soft_gen_mag    (done_mag),
      .soft_gen_clipped(done_clipped)
  );

  // the generator samples the result only with its valid
  assign soft_gen_valid   = done_valid;
  assign soft_gen_side    = done_valid ? done_side : '0;
  assign soft_gen_mag     = done_valid ? done_mag : '0;
  assign soft_gen_clipped = done_valid ? done_clipped : '0;

endmodule
