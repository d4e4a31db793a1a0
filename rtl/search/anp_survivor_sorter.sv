module anp_survivor_sorter #(
    parameter int CHILDREN = anp_pkg::CAP_LOW,
    parameter int KMAX = anp_pkg::KMAX_DEF,
    parameter int K_W = anp_pkg::K_W,
    parameter int KEY_W = anp_pkg::SKEY_W,
    parameter int ENTRY_W = anp_pkg::SURV_W,
    parameter int USER_W = anp_pkg::JOB_ID_W,
    parameter bit PRIOR_INPUT = anp_pkg::PRIOR_INPUT_DEF
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pe_sort_valid,
    input  logic                               pe_sort_first,
    input  logic                               pe_sort_last,
    input  logic [       K_W-1:0]              pe_sort_k,
    input  logic [    USER_W-1:0]              pe_sort_user,
    input  logic [2*CHILDREN-1:0][ENTRY_W-1:0] pe_sort_block,
    output logic                               sort_out_valid,
    output logic                               sort_out_first,
    output logic                               sort_out_last,
    output logic [    USER_W-1:0]              sort_out_user,
    output logic [           1:0][ENTRY_W-1:0] sort_out_entry
);

  localparam int BLOCK = 2 * CHILDREN;

  typedef struct packed {
    logic              first;
    logic              last;
    logic [K_W-1:0]    k;
    logic [USER_W-1:0] user;
  } block_side_t;

  block_side_t                           pe_batcher_side;
  logic                                  batcher_merge_valid;
  block_side_t                           batcher_merge_side;
  logic        [ BLOCK-1:0][ENTRY_W-1:0] batcher_merge_block;
  logic        [  KMAX-1:0][ENTRY_W-1:0] merge_handover_list;
  logic        [USER_W-1:0]              merge_user_held;
  logic                                  merge_handover_valid;
  logic        [   K_W-1:0]              merge_handover_k;
  logic        [USER_W-1:0]              merge_handover_user;
  logic        [   K_W-1:0]              handover_out_pairs;
  logic        [   K_W-1:0]              handover_out_remaining;
  logic        [  KMAX-1:0][ENTRY_W-1:0] handover_out_buffer;

  // sorted block
  assign pe_batcher_side = '{
          first: pe_sort_first,
          last: pe_sort_last,
          k: pe_sort_k,
          user: pe_sort_user
      };

  // the penalties of the prior build leave each parent's children unsorted, so the whole block
  // is sorted by rank there, which also takes fewer stages than the merge
  if (PRIOR_INPUT) begin : g_rank_sort
    anp_rank_sort #(
        .ENTRIES(BLOCK),
        .KEY_W  (KEY_W),
        .ENTRY_W(ENTRY_W),
        .SIDE_W ($bits(block_side_t))
    ) u_rank_sort (
        .clk            (clk),
        .rst_n          (rst_n),
        .pe_rank_valid  (pe_sort_valid),
        .pe_rank_side   (pe_batcher_side),
        .pe_rank_block  (pe_sort_block),
        .rank_sort_valid(batcher_merge_valid),
        .rank_sort_side (batcher_merge_side),
        .rank_sort_block(batcher_merge_block)
    );
  end else begin : g_batcher
    anp_batcher_merge #(
        .CHILDREN(CHILDREN),
        .KEY_W   (KEY_W),
        .ENTRY_W (ENTRY_W),
        .SIDE_W  ($bits(block_side_t))
    ) u_batcher_merge (
        .clk                (clk),
        .rst_n              (rst_n),
        .pe_batcher_valid   (pe_sort_valid),
        .pe_batcher_side    (pe_batcher_side),
        .pe_batcher_block   (pe_sort_block),
        .batcher_merge_valid(batcher_merge_valid),
        .batcher_merge_side (batcher_merge_side),
        .batcher_merge_block(batcher_merge_block)
    );
  end

  // feedback merge
  anp_feedback_merge #(
      .KMAX   (KMAX),
      .BLOCK  (BLOCK),
      .KEY_W  (KEY_W),
      .ENTRY_W(ENTRY_W),
      .K_W    (K_W)
  ) u_feedback_merge (
      .clk                (clk),
      .batcher_merge_valid(batcher_merge_valid),
      .batcher_merge_first(batcher_merge_side.first),
      .batcher_merge_k    (batcher_merge_side.k),
      .batcher_merge_block(batcher_merge_block),
      .merge_handover_list(merge_handover_list)
  );

  // hand-over after the last block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_handover_valid <= 1'b0;
    end else begin
      merge_handover_valid <= batcher_merge_valid && batcher_merge_side.last;
    end
  end

  always_ff @(posedge clk) begin
    if (batcher_merge_valid && batcher_merge_side.first) begin
      merge_user_held <= batcher_merge_side.user;
    end
  end

  always_ff @(posedge clk) begin
    if (batcher_merge_valid && batcher_merge_side.last) begin
      merge_handover_k    <= batcher_merge_side.k;
      merge_handover_user <= batcher_merge_side.first ? batcher_merge_side.user : merge_user_held;
    end
  end

  assign handover_out_pairs = (merge_handover_k + K_W'(1)) >> 1;

  // output stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_out_valid         <= 1'b0;
      sort_out_first         <= 1'b0;
      sort_out_last          <= 1'b0;
      handover_out_remaining <= '0;
    end else if (merge_handover_valid) begin
      sort_out_valid         <= 1'b1;
      sort_out_first         <= 1'b1;
      sort_out_last          <= handover_out_pairs == K_W'(1);
      handover_out_remaining <= handover_out_pairs - K_W'(1);
    end else if (sort_out_valid) begin
      sort_out_valid         <= handover_out_remaining != '0;
      sort_out_first         <= 1'b0;
      sort_out_last          <= handover_out_remaining == K_W'(1);
      handover_out_remaining <= handover_out_remaining - K_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (merge_handover_valid) begin
      sort_out_user <= merge_handover_user;
    end
  end

  // the buffer shifts two entries a cycle and fills with all ones
  for (genvar position = 0; position < KMAX; position++) begin : g_buffer
    logic [ENTRY_W-1:0] shifted;
    if (position + 2 < KMAX) begin : g_shift
      assign shifted = handover_out_buffer[position+2];
    end else begin : g_fill
      assign shifted = '1;
    end

    always_ff @(posedge clk) begin
      if (merge_handover_valid) begin
        handover_out_buffer[position] <= merge_handover_list[position];
      end else if (sort_out_valid) begin
        handover_out_buffer[position] <= shifted;
      end
    end
  end

  assign sort_out_entry = handover_out_buffer[1:0];

endmodule
