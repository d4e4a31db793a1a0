module anp_feedback_merge #(
    parameter int KMAX = anp_pkg::KMAX_DEF,
    parameter int BLOCK = 2 * anp_pkg::CAP_LOW,
    parameter int KEY_W = anp_pkg::SKEY_W,
    parameter int ENTRY_W = anp_pkg::SURV_W,
    parameter int K_W = anp_pkg::K_W
) (
    input  logic                          clk,
    input  logic                          batcher_merge_valid,
    input  logic                          batcher_merge_first,
    input  logic [  K_W-1:0]              batcher_merge_k,
    input  logic [BLOCK-1:0][ENTRY_W-1:0] batcher_merge_block,
    output logic [ KMAX-1:0][ENTRY_W-1:0] merge_handover_list
);

  localparam int CANDIDATES = KMAX + BLOCK;

  logic [KMAX-1:0][ENTRY_W-1:0] feedback;
  logic [KMAX-1:0][  BLOCK-1:0] block_less;
  logic [KMAX-1:0][ENTRY_W-1:0] merged;

  // first block of a vector sees an all-invalid list
  for (genvar slot = 0; slot < KMAX; slot++) begin : g_feedback
    assign feedback[slot] = batcher_merge_first ? '1 : merge_handover_list[slot];

    for (genvar column = 0; column < BLOCK; column++) begin : g_compare
      assign block_less[slot][column] = batcher_merge_block[column][ENTRY_W-1-:KEY_W]
          < feedback[slot][ENTRY_W-1-:KEY_W];
    end
  end

  // one-hot select per output position
  for (genvar position = 0; position < KMAX; position++) begin : g_position
    logic [CANDIDATES-1:0] pick;
    logic [ENTRY_W-1:0] selected;

    for (genvar slot = 0; slot < KMAX; slot++) begin : g_from_feedback
      localparam int AHEAD = position - slot;
      if (AHEAD >= 0 && AHEAD <= BLOCK) begin : g_reach
        logic above;
        logic below;
        if (AHEAD == 0) begin : g_head
          assign above = 1'b1;
        end else begin : g_body
          assign above = block_less[slot][AHEAD-1];
        end
        if (AHEAD == BLOCK) begin : g_tail
          assign below = 1'b1;
        end else begin : g_inner
          assign below = !block_less[slot][AHEAD];
        end
        assign pick[slot] = above & below;
      end else begin : g_miss
        assign pick[slot] = 1'b0;
      end
    end

    for (genvar column = 0; column < BLOCK; column++) begin : g_from_block
      localparam int AHEAD = position - column;
      if (AHEAD >= 0) begin : g_reach
        logic above;
        if (AHEAD == 0) begin : g_head
          assign above = 1'b1;
        end else begin : g_body
          assign above = !block_less[AHEAD-1][column];
        end
        assign pick[KMAX+column] = above & block_less[AHEAD][column];
      end else begin : g_miss
        assign pick[KMAX+column] = 1'b0;
      end
    end

    always_comb begin
      selected = '0;
      for (int slot = 0; slot < KMAX; slot++) begin
        selected |= {ENTRY_W{pick[slot]}} & feedback[slot];
      end
      for (int column = 0; column < BLOCK; column++) begin
        selected |= {ENTRY_W{pick[KMAX+column]}} & batcher_merge_block[column];
      end
    end

    // positions at or past k are forced to all ones, key and payload
    assign merged[position] = (batcher_merge_k > K_W'(position)) ? selected : '1;
  end

  always_ff @(posedge clk) begin
    if (batcher_merge_valid) begin
      merge_handover_list <= merged;
    end
  end

endmodule
