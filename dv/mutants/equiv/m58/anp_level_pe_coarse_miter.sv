module anp_level_pe_coarse_miter
  import anp_pkg::*;
#(
    parameter int LEVEL = 2,
    parameter bit QAM1024 = 1'b0,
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

  localparam int LAYERS_MAX = 8;
  localparam int CHILDREN = (LEVEL < 2) ? CAP_TOP : CAP_LOW;
  localparam bit CANCEL = (LEVEL % 2) == 0 && LEVEL > 1;
  localparam int AXIS_STAGE = CANCEL ? ((LEVEL / 2 < NUM_LAYERS) ? 3 : 4) : 0;
  localparam int MUL_STAGE = AXIS_STAGE + 1;
  localparam int GRID_STAGE = AXIS_STAGE + 2;
  localparam int SELECT_STAGE = AXIS_STAGE + 3;
  localparam int SQUARE_STAGE = AXIS_STAGE + 4;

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
      .QAM256     (1'b1),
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
      .QAM256     (1'b1),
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

  // stage flags of the stages that read the coarse flags
  for (genvar stage = GRID_STAGE; stage <= SQUARE_STAGE; stage++) begin : g_stage
    a_valid_equal :
    assert property (@(posedge clk) !rst_n
        || u_gold.stage_valid[stage] == u_mutant.stage_valid[stage]);

    a_first_equal :
    assert property (@(posedge clk) !rst_n || !u_gold.stage_valid[stage]
        || u_gold.u_coarse_tap.first[stage-GRID_STAGE]
           == u_mutant.u_coarse_tap.first[stage-GRID_STAGE]);
  end

  // the flags load on a first beat and are read at these points only. The mutants also load
  // them on the other beats and on an idle stage that holds a first flag
  a_grid_coarse_read :
  assert property (@(posedge clk) !rst_n
      || !(u_gold.stage_valid[GRID_STAGE] && u_gold.u_coarse_tap.first[0])
      || u_gold.g_coarse.grid_coarse == u_mutant.g_coarse.grid_coarse);

  a_select_coarse_read :
  assert property (@(posedge clk) !rst_n || !u_gold.stage_valid[SELECT_STAGE]
      || u_gold.select_coarse == u_mutant.select_coarse);

  a_square_coarse_read :
  assert property (@(posedge clk) !rst_n || !u_gold.stage_valid[SQUARE_STAGE]
      || u_gold.square_coarse == u_mutant.square_coarse);

endmodule

// first flags, which the miter cannot name inside their array
module anp_level_pe_coarse_tap (
    input logic [2:0] first
);
endmodule

bind anp_level_pe anp_level_pe_coarse_tap u_coarse_tap (
    .first({stage_first[SQUARE_STAGE], stage_first[SELECT_STAGE], stage_first[GRID_STAGE]})
);

bind anp_level_pe_mutant anp_level_pe_coarse_tap u_coarse_tap (
    .first({stage_first[SQUARE_STAGE], stage_first[SELECT_STAGE], stage_first[GRID_STAGE]})
);
