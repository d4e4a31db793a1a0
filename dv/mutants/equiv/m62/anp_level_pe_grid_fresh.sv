module anp_level_pe_grid_fresh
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

  localparam int CHILDREN = (LEVEL < 2) ? CAP_TOP : CAP_LOW;
  localparam bit CANCEL = (LEVEL % 2) == 0 && LEVEL > 1;
  localparam int AXIS_STAGE = CANCEL ? ((LEVEL / 2 < NUM_LAYERS) ? 3 : 4) : 0;
  localparam int MUL_STAGE = AXIS_STAGE + 1;
  localparam int GRID_STAGE = AXIS_STAGE + 2;

  // reset in the first cycle, free after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started || !rst_n);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic                   mutant_valid;
  logic                   mutant_first;
  logic                   mutant_last;
  logic  [       K_W-1:0] mutant_k;
  surv_t [2*CHILDREN-1:0] mutant_block;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_level_pe_mutant #(
      .LEVEL      (LEVEL),
      .QAM256     (1'b1),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (lane_pe_first),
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

  // load of the grid bias on a first beat of the multiply stage, one cycle back
  logic mul_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_load_q <= 1'b0;
    end else begin
      mul_load_q <= u_mutant.stage_valid[MUL_STAGE] && u_mutant.u_grid_tap.first[0];
    end
  end

  // the grid bias is read on a first beat of the grid stage only, and the beat made the load of
  // the original in the cycle before, so the extra loads of the mutant are never read
  a_read_fresh :
  assert property (@(posedge clk) !rst_n
      || !(u_mutant.stage_valid[GRID_STAGE] && u_mutant.u_grid_tap.first[1]) || mul_load_q);

endmodule

// first flags, which the check cannot name inside their array
module anp_level_pe_grid_tap (
    input logic [1:0] first
);
endmodule

bind anp_level_pe_mutant anp_level_pe_grid_tap u_grid_tap (
    .first({stage_first[GRID_STAGE], stage_first[MUL_STAGE]})
);
