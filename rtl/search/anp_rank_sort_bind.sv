bind anp_rank_sort anp_rank_sort_chk #(
    .ENTRIES(ENTRIES),
    .KEY_W  (KEY_W),
    .ENTRY_W(ENTRY_W),
    .RANK_W (RANK_W)
) u_rank_sort_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pe_rank_valid  (pe_rank_valid),
    .pe_rank_block  (pe_rank_block),
    .rank_valid     (rank_valid),
    .rank_position  (rank_position),
    .rank_sort_valid(rank_sort_valid),
    .rank_sort_block(rank_sort_block)
);
