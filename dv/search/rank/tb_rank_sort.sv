module tb_rank_sort #(
    parameter int ENTRIES = 16,
    parameter int KEY_W = anp_pkg::SKEY_W,
    parameter int ENTRY_W = 87,
    parameter int BLOCKS = 20000
);

  localparam int SIDE_W = 8;
  localparam int PAYLOAD_W = ENTRY_W - KEY_W;
  localparam int LATENCY = 2;
  localparam int WATCHDOG = 400000;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef entry_t block_t[ENTRIES];

  logic                             clk;
  logic                             rst_n;
  logic                             pe_rank_valid;
  logic [ SIDE_W-1:0]               pe_rank_side;
  logic [ENTRIES-1:0][ENTRY_W-1:0] pe_rank_block;
  logic                             rank_sort_valid;
  logic [ SIDE_W-1:0]               rank_sort_side;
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

  entry_t expected_entry[$];
  int     expected_side [$];
  int     expected_cycle[$];
  int     cycle;
  int     errors;
  int     blocks_sent;
  int     blocks_done;
  int     tied_blocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic key_t key_of(input entry_t entry);
    return entry[ENTRY_W-1-:KEY_W];
  endfunction

  function automatic entry_t random_entry(input int mode);
    entry_t entry;
    key_t   key;
    for (int bit_index = 0; bit_index < ENTRY_W; bit_index += 32) begin
      entry = (entry << 32) | ENTRY_W'($urandom);
    end
    case (mode)
      // keys from a handful of values, so that most blocks hold ties
      0: key = KEY_W'($urandom_range(0, 3));
      1: key = {KEY_W{1'b1}} - KEY_W'($urandom_range(0, 2));
      2: key = KEY_W'({16'(($urandom_range(0, 1) == 0) ? 16'hFFFF : $urandom_range(0, 7)),
                8'($urandom_range(0, 255))});
      default: key = KEY_W'({$urandom, $urandom});
    endcase
    entry[ENTRY_W-1-:KEY_W] = key;
    return entry;
  endfunction

  // reference: stable insertion sort, a tie keeps the input order
  function automatic block_t reference(input block_t block);
    block_t sorted;
    int     count;
    count = 0;
    for (int column = 0; column < ENTRIES; column++) begin
      int place;
      place = count;
      while (place > 0 && key_of(sorted[place-1]) > key_of(block[column])) begin
        sorted[place] = sorted[place-1];
        place--;
      end
      sorted[place] = block[column];
      count++;
    end
    return sorted;
  endfunction

  task automatic send_block(input int mode);
    block_t block;
    int     ties;
    for (int column = 0; column < ENTRIES; column++) begin
      block[column] = random_entry(mode);
    end
    // copies and sorted runs
    if ($urandom_range(0, 3) == 0) begin
      block[$urandom_range(0, ENTRIES - 1)] = block[$urandom_range(0, ENTRIES - 1)];
    end
    if (mode == 4) begin
      block = reference(block);
    end else if (mode == 5) begin
      block = reference(block);
      block.reverse();
    end
    ties = 0;
    for (int column = 1; column < ENTRIES; column++) begin
      for (int other = 0; other < column; other++) begin
        if (key_of(block[other]) == key_of(block[column])) begin
          ties = 1;
        end
      end
    end
    tied_blocks += ties;

    pe_rank_valid = 1'b1;
    pe_rank_side  = SIDE_W'(blocks_sent);
    for (int column = 0; column < ENTRIES; column++) begin
      pe_rank_block[column] = block[column];
    end
    block = reference(block);
    for (int column = 0; column < ENTRIES; column++) begin
      expected_entry.push_back(block[column]);
    end
    expected_side.push_back(blocks_sent);
    expected_cycle.push_back(cycle);
    blocks_sent++;
    @(negedge clk);
    pe_rank_valid = 1'b0;
    pe_rank_block = 'x;
    pe_rank_side  = 'x;
  endtask

  // output against the reference
  always @(negedge clk) begin
    if (rst_n && rank_sort_valid) begin
      if (expected_entry.size() == 0) begin
        $error("output with no block expected");
        errors++;
      end else begin
        if (cycle - expected_cycle[0] != LATENCY) begin
          $error("block %0d: latency %0d", blocks_done, cycle - expected_cycle[0]);
          errors++;
        end
        if (rank_sort_side != SIDE_W'(expected_side[0])) begin
          $error("block %0d: side %h, expected %h", blocks_done, rank_sort_side,
                 SIDE_W'(expected_side[0]));
          errors++;
        end
        for (int position = 0; position < ENTRIES; position++) begin
          if (rank_sort_block[position] !== expected_entry[position]) begin
            $error("block %0d position %0d: %h, expected %h", blocks_done, position,
                   rank_sort_block[position], expected_entry[position]);
            errors++;
          end
        end
        for (int position = 0; position < ENTRIES; position++) begin
          void'(expected_entry.pop_front());
        end
        void'(expected_side.pop_front());
        void'(expected_cycle.pop_front());
        blocks_done++;
      end
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cycle         = 0;
    errors        = 0;
    blocks_sent   = 0;
    blocks_done   = 0;
    tied_blocks   = 0;
    pe_rank_valid = 1'b0;
    pe_rank_side  = '0;
    pe_rank_block = '0;
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // back to back, then with gaps
    for (int index = 0; index < BLOCKS; index++) begin
      if (index >= BLOCKS / 2 && $urandom_range(0, 2) == 0) begin
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
      send_block($urandom_range(0, 5));
    end

    while (expected_entry.size() != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);

    if (blocks_done != blocks_sent) begin
      $error("%0d blocks sent, %0d sorted", blocks_sent, blocks_done);
      errors++;
    end
    if (tied_blocks < BLOCKS / 4) begin
      $error("only %0d of %0d blocks held a tie", tied_blocks, BLOCKS);
      errors++;
    end
    $display("blocks %0d, %0d with tied keys", blocks_done, tied_blocks);
    // checker assertions count too, so a fired assertion never prints a pass
    if (errors == 0 && anp_search_chk_pkg::failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors and %0d failed assertions", errors,
               anp_search_chk_pkg::failures);
    end
    $finish;
  end

endmodule
