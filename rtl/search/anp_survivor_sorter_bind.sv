bind anp_survivor_sorter anp_survivor_sorter_chk #(
    .CHILDREN   (CHILDREN),
    .KMAX       (KMAX),
    .K_W        (K_W),
    .KEY_W      (KEY_W),
    .ENTRY_W    (ENTRY_W),
    .PRIOR_INPUT(PRIOR_INPUT)
) u_survivor_sorter_chk (.*);
