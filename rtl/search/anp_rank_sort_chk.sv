module anp_rank_sort_chk #(
    parameter int ENTRIES = 2 * anp_pkg::CAP_LOW,
    parameter int KEY_W   = anp_pkg::SKEY_W,
    parameter int ENTRY_W = anp_pkg::SURV_W,
    parameter int RANK_W  = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pe_rank_valid,
    input logic [ENTRIES-1:0][ENTRY_W-1:0] pe_rank_block,
    input logic                            rank_valid,
    input logic [ENTRIES-1:0][ RANK_W-1:0] rank_position,
    input logic                            rank_sort_valid,
    input logic [ENTRIES-1:0][ENTRY_W-1:0] rank_sort_block
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  logic [ENTRIES-1:0][ENTRY_W-1:0] input_held;
  logic [ENTRIES-1:0][ENTRY_W-1:0] input_aligned;
  logic                            ranks_unique;
  logic                            output_sorted;
  logic                            output_permutation;

  // input block beside the two stages
  always_ff @(posedge clk) begin
    if (pe_rank_valid) begin
      input_held <= pe_rank_block;
    end
    if (rank_valid) begin
      input_aligned <= input_held;
    end
  end

  // every position taken by exactly one entry
  always_comb begin
    ranks_unique = 1'b1;
    for (int position = 0; position < ENTRIES; position++) begin
      int takers;
      takers = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        takers += int'(rank_position[entry] == RANK_W'(position));
      end
      ranks_unique &= takers == 1;
    end
  end

  always_comb begin
    output_sorted = 1'b1;
    for (int position = 1; position < ENTRIES; position++) begin
      output_sorted &= rank_sort_block[position-1][ENTRY_W-1-:KEY_W]
          <= rank_sort_block[position][ENTRY_W-1-:KEY_W];
    end
  end

  // each output entry as often in the output as in the input
  always_comb begin
    output_permutation = 1'b1;
    for (int position = 0; position < ENTRIES; position++) begin
      int in_output;
      int in_input;
      in_output = 0;
      in_input  = 0;
      for (int other = 0; other < ENTRIES; other++) begin
        in_output += int'(rank_sort_block[other] == rank_sort_block[position]);
        in_input += int'(input_aligned[other] == rank_sort_block[position]);
      end
      output_permutation &= in_output == in_input;
    end
  end

  a_rank_unique :
  assert property (@(posedge clk) disable iff (!chk_rst_n) rank_valid |-> ranks_unique)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_sorted :
  assert property (@(posedge clk) disable iff (!chk_rst_n) rank_sort_valid |-> output_sorted)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_permutation :
  assert property (@(posedge clk) disable iff (!chk_rst_n) rank_sort_valid |-> output_permutation)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

endmodule
