module anp_batcher_merge #(
    parameter int CHILDREN = anp_pkg::CAP_LOW,
    parameter int KEY_W = anp_pkg::SKEY_W,
    parameter int ENTRY_W = anp_pkg::SURV_W,
    parameter int SIDE_W = 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pe_batcher_valid,
    input  logic [    SIDE_W-1:0]              pe_batcher_side,
    input  logic [2*CHILDREN-1:0][ENTRY_W-1:0] pe_batcher_block,
    output logic                               batcher_merge_valid,
    output logic [    SIDE_W-1:0]              batcher_merge_side,
    output logic [2*CHILDREN-1:0][ENTRY_W-1:0] batcher_merge_block
);

  localparam int BLOCK = 2 * CHILDREN;
  localparam int LAYERS = $clog2(BLOCK);

  // partner of a position in one layer of the odd-even merge, -1 if it passes
  function automatic int partner(input int layer, input int position);
    int span;
    int group;
    span  = CHILDREN >> layer;
    group = position >> (LAYERS - 1 - layer);
    if (layer == 0) begin
      return (position < CHILDREN) ? position + CHILDREN : position - CHILDREN;
    end
    if ((group & 1) == 1 && position + span < BLOCK) begin
      return position + span;
    end
    if ((group & 1) == 0 && group >= 2) begin
      return position - span;
    end
    return -1;
  endfunction

  logic                           stage_valid[LAYERS+1];
  logic [SIDE_W-1:0]              stage_side [LAYERS+1];
  logic [ BLOCK-1:0][ENTRY_W-1:0] stage_block[LAYERS+1];

  assign stage_valid[0] = pe_batcher_valid;
  assign stage_side[0]  = pe_batcher_side;
  assign stage_block[0] = pe_batcher_block;

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    logic [BLOCK-1:0]              swap;
    logic [BLOCK-1:0][ENTRY_W-1:0] exchanged;

    // compare-exchange pairs
    for (genvar position = 0; position < BLOCK; position++) begin : g_position
      localparam int PARTNER = partner(layer, position);
      if (PARTNER > position) begin : g_low
        assign swap[position] = stage_block[layer][PARTNER][ENTRY_W-1-:KEY_W]
            < stage_block[layer][position][ENTRY_W-1-:KEY_W];
        assign exchanged[position] = swap[position] ? stage_block[layer][PARTNER]
            : stage_block[layer][position];
      end else if (PARTNER >= 0) begin : g_high
        assign swap[position] = 1'b0;
        assign exchanged[position] = swap[PARTNER] ? stage_block[layer][PARTNER]
            : stage_block[layer][position];
      end else begin : g_pass
        assign swap[position] = 1'b0;
        assign exchanged[position] = stage_block[layer][position];
      end
    end

    // layer register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[layer+1] <= 1'b0;
      end else begin
        stage_valid[layer+1] <= stage_valid[layer];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[layer]) begin
        stage_side[layer+1]  <= stage_side[layer];
        stage_block[layer+1] <= exchanged;
      end
    end
  end

  assign batcher_merge_valid = stage_valid[LAYERS];
  assign batcher_merge_side  = stage_side[LAYERS];
  assign batcher_merge_block = stage_block[LAYERS];

endmodule
