module anp_level_pe_rows_miter
  import anp_pkg::*;
#(
    parameter int LEVEL       = 1,
    parameter bit QAM256      = QAM256_DEF,
    parameter bit QAM1024     = QAM1024_DEF,
    parameter int LAYERS_MAX  = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             lane_pe_valid,
    input logic                             lane_pe_first,
    input logic                             lane_pe_last,
    input logic        [           K_W-1:0] lane_pe_k,
    input lvl_ctx_t                         lane_pe_ctx,
    input cplxz_t                           other_z,
    input cplx16_t     [NUM_LAYERS_MAX-2:0] other_r_off,
    input lvl_parent_t [               1:0] lane_pe_parent
);

  localparam int CHILDREN = (LEVEL < 2) ? CAP_TOP : CAP_LOW;

  // the second element sees other rows
  lvl_ctx_t other_ctx;

  always_comb begin
    other_ctx       = lane_pe_ctx;
    other_ctx.z     = other_z;
    other_ctx.r_off = other_r_off;
  end

  logic                   gold_valid;
  logic                   gold_first;
  logic                   gold_last;
  logic  [       K_W-1:0] gold_k;
  surv_t [2*CHILDREN-1:0] gold_block;
  logic                   other_valid;
  logic                   other_first;
  logic                   other_last;
  logic  [       K_W-1:0] other_k;
  surv_t [2*CHILDREN-1:0] other_block;

  anp_level_pe #(
      .LEVEL      (LEVEL),
      .CHILDREN   (CHILDREN),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (lane_pe_first),
      .lane_pe_last  (lane_pe_last),
      .lane_pe_k     (lane_pe_k),
      .lane_pe_ctx   (lane_pe_ctx),
      .lane_pe_parent(lane_pe_parent),
      .pe_sort_valid (gold_valid),
      .pe_sort_first (gold_first),
      .pe_sort_last  (gold_last),
      .pe_sort_k     (gold_k),
      .pe_sort_block (gold_block)
  );

  anp_level_pe #(
      .LEVEL      (LEVEL),
      .CHILDREN   (CHILDREN),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_other (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (lane_pe_first),
      .lane_pe_last  (lane_pe_last),
      .lane_pe_k     (lane_pe_k),
      .lane_pe_ctx   (other_ctx),
      .lane_pe_parent(lane_pe_parent),
      .pe_sort_valid (other_valid),
      .pe_sort_first (other_first),
      .pe_sort_last  (other_last),
      .pe_sort_k     (other_k),
      .pe_sort_block (other_block)
  );

  always_comb begin
    assert (gold_valid == other_valid);
    assert (gold_first == other_first);
    assert (gold_last == other_last);
    assert (gold_k == other_k);
    assert (gold_block == other_block);
  end

endmodule
