module anp_rank_sort_formal #(
    parameter int ENTRIES = 8,
    parameter int KEY_W = 4,
    parameter int ENTRY_W = 6,
    parameter int SIDE_W = 6,
    parameter bit FREE_PROBE = 1'b1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pe_rank_valid,
    input logic [ SIDE_W-1:0]              pe_rank_side,
    input logic [ENTRIES-1:0][ENTRY_W-1:0] pe_rank_block,
    input logic [ENTRY_W-1:0]              probe_entry
);

  localparam int RANK_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int COUNT_W = $clog2(ENTRIES + 1);

  logic                            rank_sort_valid;
  logic [ SIDE_W-1:0]              rank_sort_side;
  logic [ENTRIES-1:0][ENTRY_W-1:0] rank_sort_block;

  anp_rank_sort #(
      .ENTRIES(ENTRIES),
      .KEY_W  (KEY_W),
      .ENTRY_W(ENTRY_W),
      .SIDE_W (SIDE_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pe_rank_valid  (pe_rank_valid),
      .pe_rank_side   (pe_rank_side),
      .pe_rank_block  (pe_rank_block),
      .rank_sort_valid(rank_sort_valid),
      .rank_sort_side (rank_sort_side),
      .rank_sort_block(rank_sort_block)
  );

  // reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // rank stage
  logic                           rank_valid;
  logic [ENTRIES-1:0][RANK_W-1:0] rank_position;

  assign rank_valid    = u_dut.rank_valid;
  assign rank_position = u_dut.rank_position;

  // input block beside the two stages
  logic [ENTRIES-1:0][ENTRY_W-1:0] input_held;
  logic [ENTRIES-1:0][ENTRY_W-1:0] input_aligned;

  always_ff @(posedge clk) begin
    if (pe_rank_valid) begin
      input_held <= pe_rank_block;
    end
    if (rank_valid) begin
      input_aligned <= input_held;
    end
  end

  // every position taken by exactly one entry
  logic ranks_unique;

  always_comb begin
    ranks_unique = 1'b1;
    for (int position = 0; position < ENTRIES; position++) begin
      logic [COUNT_W-1:0] takers;
      takers = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        takers += COUNT_W'(rank_position[entry] == RANK_W'(position));
      end
      ranks_unique &= takers == COUNT_W'(1);
    end
  end

  // output order
  logic output_sorted;

  always_comb begin
    output_sorted = 1'b1;
    for (int position = 1; position < ENTRIES; position++) begin
      output_sorted &= rank_sort_block[position-1][ENTRY_W-1-:KEY_W]
          <= rank_sort_block[position][ENTRY_W-1-:KEY_W];
    end
  end

  // The free probe stands for every entry value, the output entries among them, so this form
  // implies the checker's count of each output entry. The solver closes it in under a minute,
  // against about 23 minutes for the checker's form (FREE_PROBE=0).
  logic output_permutation;

  if (FREE_PROBE) begin : g_probe
    logic [COUNT_W-1:0] in_output;
    logic [COUNT_W-1:0] in_input;

    always_comb begin
      in_output = '0;
      in_input  = '0;
      for (int position = 0; position < ENTRIES; position++) begin
        in_output += COUNT_W'(rank_sort_block[position] == probe_entry);
        in_input += COUNT_W'(input_aligned[position] == probe_entry);
      end
      output_permutation = in_output == in_input;
    end
  end else begin : g_each
    always_comb begin
      output_permutation = 1'b1;
      for (int position = 0; position < ENTRIES; position++) begin
        logic [COUNT_W-1:0] in_output;
        logic [COUNT_W-1:0] in_input;
        in_output = '0;
        in_input  = '0;
        for (int other = 0; other < ENTRIES; other++) begin
          in_output += COUNT_W'(rank_sort_block[other] == rank_sort_block[position]);
          in_input += COUNT_W'(input_aligned[other] == rank_sort_block[position]);
        end
        output_permutation &= in_output == in_input;
      end
    end
  end

  // The checker's implications are written here as immediate assertions, because the formal
  // front end does not read SVA implications. They also hold in the cycle after a reset, which
  // the checker skips.
  always_comb begin
    if (rst_n) begin
      a_rank_unique : assert (!rank_valid || ranks_unique);
      a_output_sorted : assert (!rank_sort_valid || output_sorted);
      a_output_permutation : assert (!rank_sort_valid || output_permutation);
    end
  end

  // reachability
  logic input_tied;
  logic input_reversed;

  always_comb begin
    input_tied     = 1'b0;
    input_reversed = 1'b1;
    for (int entry = 1; entry < ENTRIES; entry++) begin
      input_tied |= input_aligned[entry][ENTRY_W-1-:KEY_W]
          == input_aligned[entry-1][ENTRY_W-1-:KEY_W]
          && input_aligned[entry] != input_aligned[entry-1];
      input_reversed &= input_aligned[entry][ENTRY_W-1-:KEY_W]
          < input_aligned[entry-1][ENTRY_W-1-:KEY_W];
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (rank_sort_valid && input_reversed);
      cover (rank_sort_valid && input_tied && rank_sort_block != input_aligned);
    end
  end

endmodule
