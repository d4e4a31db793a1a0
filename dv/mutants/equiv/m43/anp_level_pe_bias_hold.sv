module anp_level_pe_bias_hold
  import anp_pkg::*;
#(
    parameter int LEVEL = 2,
    parameter int LAYERS_MAX = 4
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
  localparam int CANCEL_STAGES = (LEVEL / 2 < NUM_LAYERS) ? 3 : 4;
  localparam int AXIS_STAGE = ((LEVEL % 2) == 0 && LEVEL > 1) ? CANCEL_STAGES : 0;
  localparam int GRID_STAGE = AXIS_STAGE + 2;
  localparam int BIAS_W = BETA_W + 2 * 5;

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
  logic                   mutant_valid;
  logic                   mutant_first;
  logic                   mutant_last;
  logic  [       K_W-1:0] mutant_k;
  surv_t [2*CHILDREN-1:0] mutant_block;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_level_pe_mutant #(
      .LEVEL     (LEVEL),
      .CHILDREN  (CHILDREN),
      .QAM256    (1'b1),
      .QAM1024   (1'b1),
      .LAYERS_MAX(LAYERS_MAX)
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

  // grid stage operands of the select bias at its last load on a first beat
  logic grid_valid;
  logic grid_first;
  logic loaded_q;
  logic [16*BIAS_W-1:0] bias_q;
  logic [PU_W-1:0] unit_q;

  assign grid_valid = u_mutant.stage_valid[GRID_STAGE];
  assign grid_first = u_mutant.u_hold.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (grid_valid && grid_first) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grid_valid && grid_first) begin
      bias_q <= u_mutant.u_hold.bias;
      unit_q <= u_mutant.g_unit.grid_unit;
    end
  end

  // the original loads the select bias only on a first beat of the grid stage. The mutant also
  // loads it on the other beats and on an idle stage that holds a first flag, and those loads
  // write the value it already holds, because the grid stage keeps the operands of that load.
  // Before the first such load the framing sends no beat to the select stage
  a_bias_held :
  assert property (@(posedge clk) !rst_n || !loaded_q || !(grid_valid ^ grid_first)
      || (u_mutant.u_hold.bias == bias_q && u_mutant.g_unit.grid_unit == unit_q));

  a_read_loaded :
  assert property (@(posedge clk) !rst_n || !grid_valid || grid_first || loaded_q);

endmodule

// first flag and biases of the grid stage, which the check cannot name inside their arrays
module anp_level_pe_bias_tap #(
    parameter int BIAS_W = 1
) (
    input logic                 first,
    input logic [16*BIAS_W-1:0] bias
);
endmodule

bind anp_level_pe_mutant anp_level_pe_bias_tap #(
    .BIAS_W($bits(grid_bias[0]))
) u_hold (
    .first(stage_first[GRID_STAGE]),
    .bias({
      grid_bias[15],
      grid_bias[14],
      grid_bias[13],
      grid_bias[12],
      grid_bias[11],
      grid_bias[10],
      grid_bias[9],
      grid_bias[8],
      grid_bias[7],
      grid_bias[6],
      grid_bias[5],
      grid_bias[4],
      grid_bias[3],
      grid_bias[2],
      grid_bias[1],
      grid_bias[0]
    })
);
