module anp_level_pe_framed
  import anp_pkg::*;
#(
    parameter int LEVEL = 2,
    parameter int CHILDREN = (LEVEL < 2) ? CAP_TOP : CAP_LOW
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      lane_pe_valid,
    input  logic                      lane_pe_first,
    input  logic                      lane_pe_last,
    input  logic     [       K_W-1:0] lane_pe_k,
    input  lvl_ctx_t                  lane_pe_ctx,
    input  surv_t    [           1:0] lane_pe_parent,
    output logic                      pe_sort_valid,
    output logic                      pe_sort_first,
    output logic                      pe_sort_last,
    output logic     [       K_W-1:0] pe_sort_k,
    output surv_t    [2*CHILDREN-1:0] pe_sort_block
);

  // every vector opens with a first beat, the first one after reset included
  logic started_q;
  logic first_framed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (lane_pe_valid) begin
      started_q <= 1'b1;
    end
  end

  assign first_framed = lane_pe_first || !started_q;

  anp_level_pe #(
      .LEVEL   (LEVEL),
      .CHILDREN(CHILDREN)
  ) u_pe (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (first_framed),
      .lane_pe_last  (lane_pe_last),
      .lane_pe_k     (lane_pe_k),
      .lane_pe_ctx   (lane_pe_ctx),
      .lane_pe_parent(lane_pe_parent),
      .pe_sort_valid (pe_sort_valid),
      .pe_sort_first (pe_sort_first),
      .pe_sort_last  (pe_sort_last),
      .pe_sort_k     (pe_sort_k),
      .pe_sort_block (pe_sort_block)
  );

endmodule
