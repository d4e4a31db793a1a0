module anp_survivor_sorter_formal #(
    parameter int CHILDREN = 2,
    parameter int KMAX = 4,
    parameter int K_W = 3,
    parameter int KEY_W = 4,
    parameter int ENTRY_W = 6,
    parameter bit PRIOR_INPUT = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pe_sort_valid,
    input logic                               pe_sort_first,
    input logic                               pe_sort_last,
    input logic [       K_W-1:0]              pe_sort_k,
    input logic                               pe_sort_user,
    input logic [2*CHILDREN-1:0][ENTRY_W-1:0] pe_sort_block,
    input logic [     KEY_W-1:0]              probe_key_in,
    input logic [   ENTRY_W-1:0]              probe_entry_in
);

  localparam int BLOCK = 2 * CHILDREN;
  // the rank sort of the prior build takes 2 stages, the merge one a layer
  localparam int LAYERS = PRIOR_INPUT ? 2 : $clog2(BLOCK);
  localparam int DELAY = LAYERS + 2;
  localparam int COUNT_W = $clog2(KMAX * CHILDREN + 1) + 1;

  typedef struct packed {
    logic               valid;
    logic [K_W-1:0]     k;
    logic [COUNT_W-1:0] less;
    logic [COUNT_W-1:0] same;
    logic [COUNT_W-1:0] at_most;
    logic [COUNT_W-1:0] below;
    logic               seen;
    logic [COUNT_W-1:0] tie_before;
    logic [COUNT_W-1:0] tie_group;
  } summary_t;

  logic                    sort_out_valid;
  logic                    sort_out_first;
  logic                    sort_out_last;
  logic                    sort_out_user;
  logic [1:0][ENTRY_W-1:0] sort_out_entry;

  anp_survivor_sorter #(
      .CHILDREN   (CHILDREN),
      .KMAX       (KMAX),
      .K_W        (K_W),
      .KEY_W      (KEY_W),
      .ENTRY_W    (ENTRY_W),
      .USER_W     (1),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pe_sort_valid (pe_sort_valid),
      .pe_sort_first (pe_sort_first),
      .pe_sort_last  (pe_sort_last),
      .pe_sort_k     (pe_sort_k),
      .pe_sort_user  (pe_sort_user),
      .pe_sort_block (pe_sort_block),
      .sort_out_valid(sort_out_valid),
      .sort_out_first(sort_out_first),
      .sort_out_last (sort_out_last),
      .sort_out_user (sort_out_user),
      .sort_out_entry(sort_out_entry)
  );

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // symbolic probes, constant over the trace
  logic [  KEY_W-1:0] probe_key;
  logic [ENTRY_W-1:0] probe_entry;
  logic [  KEY_W-1:0] probe_entry_key;

  always_ff @(posedge clk) begin
    probe_key   <= probe_key_in;
    probe_entry <= probe_entry_in;
  end

  always_comb begin
    if (started) begin
      assume (probe_key_in == probe_key);
      assume (probe_entry_in == probe_entry);
      assume (!probe_entry[ENTRY_W-1]);
    end
  end

  assign probe_entry_key = probe_entry[ENTRY_W-1-:KEY_W];

  // input framing, the lane's rules
  logic [K_W-1:0] input_pairs;
  logic           input_open;
  logic [K_W-1:0] input_k;
  logic [K_W-1:0] input_blocks_left;
  logic [K_W-1:0] previous_k;
  logic [    3:0] drain;
  logic [    3:0] lifetime;
  logic [    3:0] drain_next;
  logic           halves_sorted;

  assign input_pairs = (pe_sort_k + K_W'(1)) >> 1;

  always_comb begin
    halves_sorted = 1'b1;
    for (int child = 1; child < CHILDREN; child++) begin
      for (int half = 0; half < 2; half++) begin
        if (pe_sort_block[half*CHILDREN+child][ENTRY_W-1-:KEY_W]
            < pe_sort_block[half*CHILDREN+child-1][ENTRY_W-1-:KEY_W]) begin
          halves_sorted = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_open        <= 1'b0;
      input_k           <= '0;
      input_blocks_left <= '0;
      previous_k        <= '0;
    end else if (pe_sort_valid) begin
      input_open        <= !pe_sort_last;
      input_k           <= pe_sort_k;
      input_blocks_left <= (pe_sort_first ? input_pairs : input_blocks_left) - K_W'(1);
      previous_k        <= pe_sort_k;
    end
  end

  // cycles until every started vector has left the output
  assign lifetime = 4'(2 * input_pairs) - 4'd2 + 4'(DELAY);

  always_comb begin
    drain_next = (drain == '0) ? '0 : drain - 4'd1;
    if (pe_sort_valid && pe_sort_first && lifetime > drain_next) begin
      drain_next = lifetime;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain <= '0;
    end else begin
      drain <= drain_next;
    end
  end

  always_comb begin
    if (rst_n && pe_sort_valid) begin
      assume (pe_sort_k >= K_W'(1) && pe_sort_k <= K_W'(KMAX));
      assume (halves_sorted || PRIOR_INPUT);
      assume (pe_sort_first == !input_open);
      assume (pe_sort_last == (pe_sort_first ? input_pairs == K_W'(1)
                                             : input_blocks_left == K_W'(1)));
    end
    if (rst_n && input_open) begin
      assume (pe_sort_valid && pe_sort_k == input_k);
    end
    if (rst_n && pe_sort_valid && pe_sort_first && pe_sort_k < previous_k) begin
      assume (drain == '0);
    end
  end

  // per-vector counts of the inputs against the probes
  summary_t block_count;
  summary_t vector_count;
  summary_t running;
  summary_t delay_line[DELAY];
  summary_t current;

  always_comb begin
    block_count = '0;
    for (int column = 0; column < BLOCK; column++) begin
      if (pe_sort_block[column][ENTRY_W-1-:KEY_W] < probe_key) begin
        block_count.less = block_count.less + COUNT_W'(1);
      end
      if (pe_sort_block[column] == probe_entry) begin
        block_count.same = block_count.same + COUNT_W'(1);
      end
      if (pe_sort_block[column][ENTRY_W-1-:KEY_W] <= probe_entry_key) begin
        block_count.at_most = block_count.at_most + COUNT_W'(1);
      end
      if (pe_sort_block[column][ENTRY_W-1-:KEY_W] < probe_entry_key) begin
        block_count.below = block_count.below + COUNT_W'(1);
      end
      if (pe_sort_block[column][ENTRY_W-1-:KEY_W] == probe_entry_key) begin
        block_count.tie_group = block_count.tie_group + COUNT_W'(1);
      end
    end
    block_count.seen   = block_count.same != '0;

    // equal keys of earlier blocks go first, inside a block in any order
    vector_count       = block_count;
    vector_count.valid = pe_sort_valid && pe_sort_last;
    vector_count.k     = pe_sort_k;
    if (!block_count.seen) begin
      vector_count.tie_before = block_count.tie_group;
    end
    if (!pe_sort_first) begin
      vector_count.less    = running.less + block_count.less;
      vector_count.same    = running.same + block_count.same;
      vector_count.at_most = running.at_most + block_count.at_most;
      vector_count.below   = running.below + block_count.below;
      vector_count.seen    = running.seen || block_count.seen;
      if (running.seen) begin
        vector_count.tie_before = running.tie_before;
        vector_count.tie_group  = running.tie_group;
      end else begin
        vector_count.tie_before = running.tie_before + (block_count.seen ? '0 : block_count.tie_group);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pe_sort_valid) begin
      running <= vector_count;
    end
  end

  // the output starts a fixed delay after the last block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        delay_line[stage].valid <= 1'b0;
      end
    end else begin
      delay_line[0] <= vector_count;
      for (int stage = 1; stage < DELAY; stage++) begin
        delay_line[stage] <= delay_line[stage-1];
      end
    end
  end

  // output side counts
  logic     [COUNT_W-1:0] output_less;
  logic     [COUNT_W-1:0] output_same;
  logic     [COUNT_W-1:0] output_pair;
  logic     [  KEY_W-1:0] output_previous_key;
  logic     [COUNT_W-1:0] total_less;
  logic     [COUNT_W-1:0] total_same;
  logic     [COUNT_W-1:0] expected_less;
  logic                   second_counted;
  summary_t               stream;

  assign stream = sort_out_first ? delay_line[DELAY-1] : current;
  assign second_counted = !(sort_out_last && stream.k[0]);

  always_comb begin
    total_less = sort_out_first ? '0 : output_less;
    total_same = sort_out_first ? '0 : output_same;
    if (sort_out_entry[0][ENTRY_W-1-:KEY_W] < probe_key) begin
      total_less = total_less + COUNT_W'(1);
    end
    if (sort_out_entry[0] == probe_entry) begin
      total_same = total_same + COUNT_W'(1);
    end
    if (second_counted && sort_out_entry[1][ENTRY_W-1-:KEY_W] < probe_key) begin
      total_less = total_less + COUNT_W'(1);
    end
    if (second_counted && sort_out_entry[1] == probe_entry) begin
      total_same = total_same + COUNT_W'(1);
    end
    expected_less = (stream.less < COUNT_W'(stream.k)) ? stream.less : COUNT_W'(stream.k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_pair <= '0;
    end else if (sort_out_valid) begin
      current             <= stream;
      output_less         <= total_less;
      output_same         <= total_same;
      output_previous_key <= sort_out_entry[1][ENTRY_W-1-:KEY_W];
      output_pair         <= sort_out_last ? '0 : output_pair + COUNT_W'(1);
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // framing
      assert ((sort_out_valid && sort_out_first) == delay_line[DELAY-1].valid);
      assert (!sort_out_valid || sort_out_first == (output_pair == '0));
      assert (output_pair < COUNT_W'(KMAX / 2));
      assert (sort_out_valid || output_pair == '0);
      assert (!sort_out_valid || sort_out_last
              == (output_pair + COUNT_W'(1) == COUNT_W'((stream.k + K_W'(1)) >> 1)));
      assert (!(sort_out_valid && sort_out_last && stream.k[0]) || sort_out_entry[1][ENTRY_W-1]);
      assert (!sort_out_valid || drain != '0);

      // order
      assert (!sort_out_valid || sort_out_entry[0][ENTRY_W-1-:KEY_W]
              <= sort_out_entry[1][ENTRY_W-1-:KEY_W]);
      assert (!sort_out_valid || sort_out_first
              || output_previous_key <= sort_out_entry[0][ENTRY_W-1-:KEY_W]);

      // content: the k smallest keys, and every entry that fits whole
      if (sort_out_valid && sort_out_last) begin
        assert (total_less == expected_less);
        assert (total_same <= stream.same);
        if (stream.at_most <= COUNT_W'(stream.k)) begin
          assert (total_same == stream.same);
        end
        if (stream.seen && stream.below + stream.tie_before + stream.tie_group
            <= COUNT_W'(stream.k)) begin
          assert (total_same != '0);
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (sort_out_valid && sort_out_last && stream.k == K_W'(KMAX) && total_same == COUNT_W'(2));
      cover (sort_out_valid && sort_out_last && stream.at_most > COUNT_W'(stream.k)
             && total_same != '0 && total_less == COUNT_W'(stream.k - K_W'(1)));
      cover (sort_out_valid && sort_out_last && stream.k == K_W'(3) && pe_sort_valid
             && pe_sort_first && pe_sort_k == K_W'(3));
      cover (sort_out_valid && sort_out_last && stream.k == K_W'(1) && drain > 4'd4);
    end
  end

endmodule
