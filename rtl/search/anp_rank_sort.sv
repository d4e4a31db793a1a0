module anp_rank_sort #(
    parameter int ENTRIES = 2 * anp_pkg::CAP_LOW,
    parameter int KEY_W   = anp_pkg::SKEY_W,
    parameter int ENTRY_W = anp_pkg::SURV_W,
    parameter int SIDE_W  = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            pe_rank_valid,
    input  logic [ SIDE_W-1:0]              pe_rank_side,
    input  logic [ENTRIES-1:0][ENTRY_W-1:0] pe_rank_block,
    output logic                            rank_sort_valid,
    output logic [ SIDE_W-1:0]              rank_sort_side,
    output logic [ENTRIES-1:0][ENTRY_W-1:0] rank_sort_block
);

  localparam int RANK_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  logic [ENTRIES-1:0][ENTRIES-1:0] ahead;
  logic [ENTRIES-1:0][ RANK_W-1:0] rank_count;
  logic                            rank_valid;
  logic [ SIDE_W-1:0]              rank_side;
  logic [ENTRIES-1:0][ENTRY_W-1:0] rank_block;
  logic [ENTRIES-1:0][ RANK_W-1:0] rank_position;

  // pairwise order, a tie goes to the lower position so that the ranks form a permutation
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_row
    for (genvar other = 0; other < ENTRIES; other++) begin : g_column
      if (other < entry) begin : g_lower
        assign ahead[entry][other] = pe_rank_block[other][ENTRY_W-1-:KEY_W]
            <= pe_rank_block[entry][ENTRY_W-1-:KEY_W];
      end else if (other > entry) begin : g_upper
        assign ahead[entry][other] = !ahead[other][entry];
      end else begin : g_self
        assign ahead[entry][other] = 1'b0;
      end
    end
  end

  // rank count
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      rank_count[entry] = '0;
      for (int other = 0; other < ENTRIES; other++) begin
        rank_count[entry] += RANK_W'(ahead[entry][other]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_valid      <= 1'b0;
      rank_sort_valid <= 1'b0;
    end else begin
      rank_valid      <= pe_rank_valid;
      rank_sort_valid <= rank_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pe_rank_valid) begin
      rank_side     <= pe_rank_side;
      rank_block    <= pe_rank_block;
      rank_position <= rank_count;
    end
  end

  // select by rank
  for (genvar position = 0; position < ENTRIES; position++) begin : g_position
    logic [ENTRY_W-1:0] selected;

    always_comb begin
      selected = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        selected |= {ENTRY_W{rank_position[entry] == RANK_W'(position)}} & rank_block[entry];
      end
    end

    always_ff @(posedge clk) begin
      if (rank_valid) begin
        rank_sort_block[position] <= selected;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid) begin
      rank_sort_side <= rank_side;
    end
  end

endmodule
