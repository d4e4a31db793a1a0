module anp_level_pe_miter
  import anp_pkg::*;
#(
    parameter int LEVEL = 2,
    parameter bit QAM1024 = 1'b0,
    parameter int LAYERS_MAX = 4,
    parameter bit PRIOR_INPUT = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lane_pe_valid,
    input logic                  lane_pe_first,
    input logic                  lane_pe_last,
    input logic        [K_W-1:0] lane_pe_k,
    input lvl_ctx_t              lane_pe_ctx,
    input lvl_parent_t [    1:0] lane_pe_parent
);

  localparam int CHILDREN = CAP_LOW;
  localparam int AXIS_STAGE = (LEVEL / 2 < NUM_LAYERS) ? 3 : 4;

  // reset in the first cycle, free after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started || !rst_n);
  end

  // every vector opens with a first beat, the first one after reset included
  logic beat_seen_q;
  logic first_framed;

  assign first_framed = lane_pe_first || !beat_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_seen_q <= 1'b0;
    end else if (lane_pe_valid) begin
      beat_seen_q <= 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic                   gold_valid;
  logic                   gold_first;
  logic                   gold_last;
  logic  [       K_W-1:0] gold_k;
  surv_t [2*CHILDREN-1:0] gold_block;
  logic                   mutant_valid;
  logic                   mutant_first;
  logic                   mutant_last;
  logic  [       K_W-1:0] mutant_k;
  surv_t [2*CHILDREN-1:0] mutant_block;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_level_pe #(
      .LEVEL      (LEVEL),
      .CHILDREN   (CHILDREN),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (first_framed),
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

  anp_level_pe_mutant #(
      .LEVEL      (LEVEL),
      .CHILDREN   (CHILDREN),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (first_framed),
      .lane_pe_last  (lane_pe_last),
      .lane_pe_k     (lane_pe_k),
      .lane_pe_ctx   (lane_pe_ctx),
      .lane_pe_parent(lane_pe_parent),
      .pe_sort_valid (mutant_valid),
      .pe_sort_first (mutant_first),
      .pe_sort_last  (mutant_last),
      .pe_sort_k     (mutant_k),
      .pe_sort_block (mutant_block)
  );

  // the stage parameters are the only state the mutated line writes, and
  // the axis stage reads them only with a valid beat
  a_params_read :
  assert property (@(posedge clk) !rst_n || !u_gold.stage_valid[AXIS_STAGE]
      || u_gold.u_tap.params == u_mutant.u_tap.params);

  a_valid_equal :
  assert property (@(posedge clk) !rst_n || u_gold.stage_valid[AXIS_STAGE]
      == u_mutant.stage_valid[AXIS_STAGE]);

endmodule

// the parameters of the axis stage, which the miter cannot name inside the array
module anp_level_pe_tap #(
    parameter int WIDTH = 1
) (
    input logic [WIDTH-1:0] params
);
endmodule

bind anp_level_pe anp_level_pe_tap #(
    .WIDTH($bits(stage_params[AXIS_STAGE]))
) u_tap (.params(stage_params[AXIS_STAGE]));

bind anp_level_pe_mutant anp_level_pe_tap #(
    .WIDTH($bits(stage_params[AXIS_STAGE]))
) u_tap (.params(stage_params[AXIS_STAGE]));
