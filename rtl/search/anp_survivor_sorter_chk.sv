module anp_survivor_sorter_chk #(
    parameter int CHILDREN = anp_pkg::CAP_LOW,
    parameter int KMAX = anp_pkg::KMAX_DEF,
    parameter int K_W = anp_pkg::K_W,
    parameter int KEY_W = anp_pkg::SKEY_W,
    parameter int ENTRY_W = anp_pkg::SURV_W,
    parameter bit PRIOR_INPUT = anp_pkg::PRIOR_INPUT_DEF
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pe_sort_valid,
    input logic                               pe_sort_first,
    input logic                               pe_sort_last,
    input logic [       K_W-1:0]              pe_sort_k,
    input logic [2*CHILDREN-1:0][ENTRY_W-1:0] pe_sort_block,
    input logic                               sort_out_valid,
    input logic                               sort_out_first,
    input logic                               sort_out_last,
    input logic [           1:0][ENTRY_W-1:0] sort_out_entry,
    input logic                               merge_handover_valid
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int DEPTH = 16;
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int BLOCK = 2 * CHILDREN;
  localparam int COLUMN_W = $clog2(BLOCK);
  localparam int COUNT_W = $clog2(KMAX * CHILDREN + 1) + 1;

  // counts of one probe entry per vector
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [COUNT_W-1:0] below;
    logic [COUNT_W-1:0] same;
    logic [COUNT_W-1:0] at_most;
    logic [COUNT_W-1:0] tie_group;
  } probe_count_t;

  logic         [      K_W-1:0] input_pairs;
  logic                         input_open;
  logic         [      K_W-1:0] input_k;
  logic         [      K_W-1:0] input_blocks_left;
  logic                         halves_sorted;
  logic         [      K_W-1:0] previous_k;
  logic         [  POINTER_W:0] vectors_in_flight;
  logic         [      K_W-1:0] k_queue           [     DEPTH];
  logic         [POINTER_W-1:0] queue_write;
  logic         [POINTER_W-1:0] queue_read;
  logic         [      K_W-1:0] output_k;
  logic         [      K_W-1:0] output_pairs;
  logic         [      K_W-1:0] output_index;
  logic         [    KEY_W-1:0] previous_key;
  logic                         vector_in;
  logic                         vector_out;

  logic         [ COLUMN_W-1:0] probe_column;
  probe_count_t                 block_probe;
  probe_count_t                 running_probe;
  probe_count_t                 probe_queue       [     DEPTH];
  logic         [POINTER_W-1:0] probe_write;
  probe_count_t                 output_probe;
  logic         [    KEY_W-1:0] output_probe_key;
  logic                         second_counted;
  logic         [  COUNT_W-1:0] output_below;
  logic         [  COUNT_W-1:0] output_same;
  logic         [  COUNT_W-1:0] total_below;
  logic         [  COUNT_W-1:0] total_same;
  logic         [  COUNT_W-1:0] expected_below;
  logic         [  COUNT_W-1:0] output_k_count;

  logic         [    KEY_W-1:0] block_key         [2*CHILDREN];
  logic         [    KEY_W-1:0] output_key        [         2];

  for (genvar column = 0; column < 2 * CHILDREN; column++) begin : g_block_key
    assign block_key[column] = pe_sort_block[column][ENTRY_W-1-:KEY_W];
  end

  assign output_key[0] = sort_out_entry[0][ENTRY_W-1-:KEY_W];
  assign output_key[1] = sort_out_entry[1][ENTRY_W-1-:KEY_W];

  assign input_pairs = (pe_sort_k + K_W'(1)) >> 1;
  assign vector_in = pe_sort_valid && pe_sort_first;
  assign vector_out = sort_out_valid && sort_out_last;

  always_comb begin
    halves_sorted = 1'b1;
    for (int child = 1; child < CHILDREN; child++) begin
      if (block_key[child] < block_key[child-1]) begin
        halves_sorted = 1'b0;
      end
      if (block_key[CHILDREN+child] < block_key[CHILDREN+child-1]) begin
        halves_sorted = 1'b0;
      end
    end
  end

  // input framing state
  always_ff @(posedge clk or negedge rst_n) begin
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

  // k of every vector in flight, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vectors_in_flight <= '0;
      queue_write       <= '0;
      queue_read        <= '0;
    end else begin
      vectors_in_flight <= vectors_in_flight + (POINTER_W + 1)'(vector_in)
          - (POINTER_W + 1)'(vector_out);
      if (vector_in) begin
        queue_write <= queue_write + POINTER_W'(1);
      end
      if (vector_out) begin
        queue_read <= queue_read + POINTER_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vector_in) begin
      k_queue[queue_write] <= pe_sort_k;
    end
  end

  assign output_k     = k_queue[queue_read];
  assign output_pairs = (output_k + K_W'(1)) >> 1;

  // probe entry, one column of the first block, rotating per vector
  always_comb begin
    block_probe = '0;
    block_probe.entry = pe_sort_first ? pe_sort_block[probe_column] : running_probe.entry;
    for (int column = 0; column < BLOCK; column++) begin
      if (block_key[column] < block_probe.entry[ENTRY_W-1-:KEY_W]) begin
        block_probe.below = block_probe.below + COUNT_W'(1);
      end
      if (pe_sort_block[column] == block_probe.entry) begin
        block_probe.same = block_probe.same + COUNT_W'(1);
      end
      if (block_key[column] <= block_probe.entry[ENTRY_W-1-:KEY_W]) begin
        block_probe.at_most = block_probe.at_most + COUNT_W'(1);
      end
      if (block_key[column] == block_probe.entry[ENTRY_W-1-:KEY_W]) begin
        block_probe.tie_group = block_probe.tie_group + COUNT_W'(1);
      end
    end
    if (!pe_sort_first) begin
      block_probe.below     = block_probe.below + running_probe.below;
      block_probe.same      = block_probe.same + running_probe.same;
      block_probe.at_most   = block_probe.at_most + running_probe.at_most;
      block_probe.tie_group = running_probe.tie_group;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_column <= '0;
      probe_write  <= '0;
    end else begin
      if (vector_in) begin
        probe_column <= probe_column + COLUMN_W'(1);
      end
      if (pe_sort_valid && pe_sort_last) begin
        probe_write <= probe_write + POINTER_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pe_sort_valid) begin
      running_probe <= block_probe;
    end
    if (pe_sort_valid && pe_sort_last) begin
      probe_queue[probe_write] <= block_probe;
    end
  end

  // probe counts on the output side, up to position k
  assign output_probe = probe_queue[queue_read];
  assign output_probe_key = output_probe.entry[ENTRY_W-1-:KEY_W];
  assign second_counted = !(sort_out_last && output_k[0]);
  assign output_k_count = COUNT_W'(output_k);
  assign expected_below   = (output_probe.below < output_k_count) ? output_probe.below
      : output_k_count;

  always_comb begin
    total_below = sort_out_first ? '0 : output_below;
    total_same  = sort_out_first ? '0 : output_same;
    if (output_key[0] < output_probe_key) begin
      total_below = total_below + COUNT_W'(1);
    end
    if (sort_out_entry[0] == output_probe.entry) begin
      total_same = total_same + COUNT_W'(1);
    end
    if (second_counted && output_key[1] < output_probe_key) begin
      total_below = total_below + COUNT_W'(1);
    end
    if (second_counted && sort_out_entry[1] == output_probe.entry) begin
      total_same = total_same + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (sort_out_valid) begin
      output_below <= total_below;
      output_same  <= total_same;
    end
  end

  // output position within the vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_index <= '0;
      previous_key <= '0;
    end else if (sort_out_valid) begin
      output_index <= sort_out_last ? '0 : output_index + K_W'(1);
      previous_key <= output_key[1];
    end
  end

  // input rules, the prior build sorts blocks of any order
  a_input_k_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pe_sort_valid |-> pe_sort_k >= K_W'(1) && pe_sort_k <= K_W'(KMAX))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_input_halves_sorted :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pe_sort_valid && !PRIOR_INPUT |-> halves_sorted)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_input_first_opens :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pe_sort_valid && !input_open |-> pe_sort_first)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_input_no_gap :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      input_open |-> pe_sort_valid && !pe_sort_first && pe_sort_k == input_k)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_input_block_count :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pe_sort_valid |->
      pe_sort_last == (pe_sort_first ? input_pairs == K_W'(1) : input_blocks_left == K_W'(1)))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_input_smaller_k_waits :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      vector_in && pe_sort_k < previous_k |-> vectors_in_flight == '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_input_queue_room :
  assert property (@(posedge clk) disable iff (!chk_rst_n) vectors_in_flight < (POINTER_W + 1)'(DEPTH))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  // output framing
  a_output_continues :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && !sort_out_last |=> sort_out_valid && !sort_out_first)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_starts_first :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && output_index == '0 |-> sort_out_first)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_expected :
  assert property (@(posedge clk) disable iff (!chk_rst_n) sort_out_valid |-> vectors_in_flight != '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_count :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid |-> sort_out_last == (output_index + K_W'(1) == output_pairs))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_odd_k_tail :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && sort_out_last && output_k[0] |-> sort_out_entry[1][ENTRY_W-1])
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_no_overlap :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      merge_handover_valid |-> !sort_out_valid || sort_out_last)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  // output order
  a_output_pair_sorted :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid |-> output_key[0] <= output_key[1])
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_stream_sorted :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && !sort_out_first |-> previous_key <= output_key[0])
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  // output content against the probe
  a_output_k_smallest :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && sort_out_last |-> total_below == expected_below)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_no_duplicate :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && sort_out_last && !output_probe.entry[ENTRY_W-1]
      |-> total_same <= output_probe.same)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_nothing_lost :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && sort_out_last && !output_probe.entry[ENTRY_W-1]
      && output_probe.at_most <= output_k_count |-> total_same == output_probe.same)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_output_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      sort_out_valid && sort_out_last && !output_probe.entry[ENTRY_W-1]
      && output_probe.below + output_probe.tie_group <= output_k_count |-> total_same != '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

endmodule
