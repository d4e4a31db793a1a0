module anp_llr_gen_odd
  import anp_pkg::*;
#(
    parameter  bit          SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter  bit          QAM256      = QAM256_DEF,
    parameter  bit          QAM1024     = QAM1024_DEF,
    parameter  int unsigned LLR_W       = LLR_W_DEF,
    parameter  int unsigned LAYERS_MAX  = LAYERS_MAX_DEF,
    parameter  bit          PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int unsigned OUT_BITS    = out_bits(QAM1024, LAYERS_MAX)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              lane_llr_valid,
    input  logic                              lane_llr_first,
    input  logic                              lane_llr_last,
    input  final_t  [         1:0]            lane_llr_entry,
    input  lctx_t                             lane_llr_ctx,
    output logic                              llr_disp_valid,
    output result_t                           llr_disp_res,
    output logic    [OUT_BITS-1:0][LLR_W-1:0] llr_disp_llr,
    output logic                              llr_disp_code_pop,
    input  pcode_t                            disp_llr_code
);

  // symbols lie on the odd-integer grid
  final_t [1:0] entry_odd;

  always_comb begin
    entry_odd = lane_llr_entry;
    for (int entry = 0; entry < 2; entry++) begin
      for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
        entry_odd[entry].x[layer].re[0] = 1'b1;
        entry_odd[entry].x[layer].im[0] = 1'b1;
      end
    end
  end

  anp_llr_gen #(
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LLR_W      (LLR_W),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_gen (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_llr_valid   (lane_llr_valid),
      .lane_llr_first   (lane_llr_first),
      .lane_llr_last    (lane_llr_last),
      .lane_llr_entry   (entry_odd),
      .lane_llr_ctx     (lane_llr_ctx),
      .llr_disp_valid   (llr_disp_valid),
      .llr_disp_res     (llr_disp_res),
      .llr_disp_llr     (llr_disp_llr),
      .llr_disp_code_pop(llr_disp_code_pop),
      .disp_llr_code    (disp_llr_code)
  );

endmodule
