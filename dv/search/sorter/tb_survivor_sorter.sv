module tb_survivor_sorter #(
    parameter int CHILDREN = 4,
    parameter int KMAX = 32,
    parameter bit QAM256 = 1'b1,
    parameter bit QAM1024 = 1'b0,
    parameter int LAYERS_MAX = 4,
    parameter bit PRIOR_INPUT = 1'b0,
    parameter int RANDOM_VECTORS = 2000
);

  localparam int K_W = anp_pkg::K_W;
  localparam int PED_W = anp_pkg::PED_W;
  localparam int SLOT_W = anp_pkg::SLOT_IDX_W;
  localparam int RANK_W = anp_pkg::RANK_W;
  localparam int KEY_W = anp_pkg::SKEY_W;
  localparam int ENTRY_W = anp_pkg::stored_surv_width(QAM256, QAM1024, LAYERS_MAX);
  localparam int PAYLOAD_W = ENTRY_W - KEY_W;
  localparam int USER_W = 4;
  localparam int BLOCK = 2 * CHILDREN;
  // the prior build sorts the block in two stages, the merge takes one a layer
  localparam int LAYERS = PRIOR_INPUT ? 2 : $clog2(BLOCK);
  localparam int WATCHDOG = 200000;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [KEY_W-1:0] key_t;

  logic                           clk;
  logic                           rst_n;
  logic                           pe_sort_valid;
  logic                           pe_sort_first;
  logic                           pe_sort_last;
  logic [   K_W-1:0]              pe_sort_k;
  logic [USER_W-1:0]              pe_sort_user;
  logic [ BLOCK-1:0][ENTRY_W-1:0] pe_sort_block;
  logic                           sort_out_valid;
  logic                           sort_out_first;
  logic                           sort_out_last;
  logic [USER_W-1:0]              sort_out_user;
  logic [       1:0][ENTRY_W-1:0] sort_out_entry;

  anp_survivor_sorter #(
      .CHILDREN(CHILDREN),
      .KMAX    (KMAX),
      .K_W     (K_W),
      .KEY_W   (KEY_W),
      .ENTRY_W (ENTRY_W),
      .USER_W  (USER_W),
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

  // expected stream, two entries per output cycle
  entry_t expected_entry[$];
  bit     expected_exact[$];
  int     expected_k    [$];
  int     expected_user [$];
  int     expected_start[$];
  int     cycle;
  int     errors;
  int     vectors_done;
  int     vectors_sent;
  int     previous_k;
  int     latency_k16;
  int     output_pair;

  function automatic key_t key_of(input entry_t entry);
    return entry[ENTRY_W-1-:KEY_W];
  endfunction

  function automatic int blocks_of(input int k);
    return (k + 1) / 2;
  endfunction

  // clock and watchdog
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

  // random entry of one parent
  function automatic entry_t make_entry(input int slot, input int rank, input int mode);
    logic                   invalid;
    logic   [    PED_W-1:0] ped;
    logic   [PAYLOAD_W-1:0] payload;
    entry_t                 entry;
    payload = '0;
    invalid = ($urandom_range(0, 99) < ((mode == 2) ? 40 : 5));
    case ($urandom_range(
        0, 3
    ))
      0: ped = PED_W'($urandom_range(0, 15));
      1: ped = '1;
      default: ped = PED_W'($urandom);
    endcase
    if (mode == 1 && $urandom_range(0, 1) == 1) begin
      ped = '1;
    end
    for (int bit_index = 0; bit_index < PAYLOAD_W; bit_index += 32) begin
      payload = (payload << 32) | PAYLOAD_W'($urandom);
    end
    entry = {invalid, ped, SLOT_W'(slot), RANK_W'(rank), payload};
    if (invalid) begin
      entry[ENTRY_W-2:0] = (ENTRY_W - 1)'({$urandom, $urandom, $urandom, $urandom});
    end
    return entry;
  endfunction

  // one vector: build blocks, compute the reference, drive
  task automatic send_vector(input int k, input int mode);
    int     blocks;
    entry_t inputs [    $];
    entry_t block  [BLOCK];
    key_t   reused [    $];
    entry_t sorted [    $];
    entry_t insert;
    int     place;
    int     user;

    blocks = blocks_of(k);

    // smaller k waits until the previous output has left
    if (k < previous_k) begin
      while (expected_k.size() != 0 || sort_out_valid) begin
        @(negedge clk);
      end
    end
    previous_k = k;

    // gap before the vector
    if (mode != 3 && $urandom_range(0, 3) == 0) begin
      repeat ($urandom_range(1, 4)) @(negedge clk);
    end

    user = vectors_sent % (1 << USER_W);
    vectors_sent++;

    for (int index = 0; index < blocks; index++) begin
      reused.delete();
      for (int half = 0; half < 2; half++) begin
        for (int child = 0; child < CHILDREN; child++) begin
          entry_t entry;
          entry = make_entry(2 * index + half, child, mode);
          // ties across blocks keep their order, ties within a block are copies
          if (mode == 4 && $urandom_range(0, 3) == 0) begin
            if (inputs.size() != 0 && $urandom_range(0, 1) == 0) begin
              entry_t earlier;
              earlier = inputs[$urandom_range(0, inputs.size()-1)];
              if (!earlier[ENTRY_W-1] && !(key_of(earlier) inside {reused})) begin
                entry[ENTRY_W-1-:KEY_W] = key_of(earlier);
                reused.push_back(key_of(earlier));
              end
            end else if (half * CHILDREN + child > 0) begin
              entry = block[$urandom_range(0, half*CHILDREN+child-1)];
            end
          end
          if (index == blocks - 1 && half == 1 && k % 2 == 1 && $urandom_range(0, 3) != 0) begin
            entry[ENTRY_W-1] = 1'b1;
          end
          block[half*CHILDREN+child] = entry;
        end
      end

      // each half sorted by key, the prior build also takes blocks in any order
      for (int half = 0; half < 2; half++) begin
        if (PRIOR_INPUT && $urandom_range(0, 3) != 0) begin
          continue;
        end
        for (int outer = 1; outer < CHILDREN; outer++) begin
          for (int inner = outer; inner > 0; inner--) begin
            if (key_of(block[half*CHILDREN+inner]) < key_of(block[half*CHILDREN+inner-1])) begin
              entry_t swap;
              swap = block[half*CHILDREN+inner];
              block[half*CHILDREN+inner] = block[half*CHILDREN+inner-1];
              block[half*CHILDREN+inner-1] = swap;
            end
          end
        end
      end

      if (PRIOR_INPUT && $urandom_range(0, 1) == 0) begin
        block.shuffle();
      end

      for (int column = 0; column < BLOCK; column++) begin
        inputs.push_back(block[column]);
      end

      pe_sort_valid = 1'b1;
      pe_sort_first = (index == 0);
      pe_sort_last  = (index == blocks - 1);
      pe_sort_k     = K_W'(k);
      pe_sort_user  = USER_W'(user);
      for (int column = 0; column < BLOCK; column++) begin
        pe_sort_block[column] = block[column];
      end
      if (index == 0) begin
        expected_start.push_back(cycle);
      end

      // reference after the last block, before the output can start
      if (index == blocks - 1) begin
        sorted.delete();
        foreach (inputs[position]) begin
          insert = inputs[position];
          place  = sorted.size();
          while (place > 0 && key_of(
              sorted[place-1]
          ) > key_of(
              insert
          )) begin
            place--;
          end
          sorted.insert(place, insert);
        end
        for (int position = 0; position < 2 * blocks; position++) begin
          if (position < k) begin
            expected_entry.push_back(sorted[position]);
            expected_exact.push_back(!sorted[position][ENTRY_W-1]);
          end else begin
            expected_entry.push_back('1);
            expected_exact.push_back(1'b0);
          end
        end
        expected_k.push_back(k);
        expected_user.push_back(user);
      end
      @(negedge clk);
    end

    pe_sort_valid = 1'b0;
    pe_sort_first = 1'b0;
    pe_sort_last  = 1'b0;
  endtask

  // output checker
  task automatic check_output();
    if (rst_n && sort_out_valid) begin
      if (expected_k.size() == 0) begin
        $error("output with no vector expected");
        errors++;
      end else begin
        if (sort_out_first) begin
          int latency;
          latency = cycle - expected_start[0];
          if (output_pair != 0) begin
            $error("first flag inside a vector");
            errors++;
          end
          if (latency != blocks_of(expected_k[0]) - 1 + LAYERS + 2) begin
            $error("latency %0d at k %0d", latency, expected_k[0]);
            errors++;
          end
          if (expected_k[0] == 16) begin
            latency_k16 = latency;
          end
          if (sort_out_user != USER_W'(expected_user[0])) begin
            $error("user %0h, expected %0h", sort_out_user, expected_user[0]);
            errors++;
          end
        end else if (output_pair == 0) begin
          $error("vector starts without the first flag");
          errors++;
        end

        for (int side = 0; side < 2; side++) begin
          entry_t expected;
          bit     exact;
          expected = expected_entry.pop_front();
          exact    = expected_exact.pop_front();
          if (exact && sort_out_entry[side] !== expected) begin
            $error("vector %0d k %0d position %0d: %h, expected %h", vectors_done, expected_k[0],
                   2 * output_pair + side, sort_out_entry[side], expected);
            errors++;
          end else if (!exact && sort_out_entry[side][ENTRY_W-1] !== 1'b1) begin
            $error("vector %0d k %0d position %0d: valid %h where invalid was expected",
                   vectors_done, expected_k[0], 2 * output_pair + side, sort_out_entry[side]);
            errors++;
          end
        end

        if (sort_out_last != (output_pair + 1 == blocks_of(expected_k[0]))) begin
          $error("last flag at pair %0d of k %0d", output_pair, expected_k[0]);
          errors++;
        end
        if (sort_out_last) begin
          void'(expected_k.pop_front());
          void'(expected_user.pop_front());
          void'(expected_start.pop_front());
          output_pair = 0;
          vectors_done++;
        end else begin
          output_pair++;
        end
      end
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      check_output();
    end
  end

  // stimulus
  initial begin
    int seed;
    int order[$];
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cycle         = 0;
    errors        = 0;
    vectors_done  = 0;
    vectors_sent  = 0;
    previous_k    = 0;
    latency_k16   = -1;
    output_pair   = 0;
    pe_sort_valid = 1'b0;
    pe_sort_first = 1'b0;
    pe_sort_last  = 1'b0;
    pe_sort_k     = '0;
    pe_sort_user  = '0;
    pe_sort_block = '0;
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // every k in random order, each data mode
    for (int round = 0; round < 5; round++) begin
      order.delete();
      for (int k = 1; k <= KMAX; k++) begin
        order.push_back(k);
      end
      order.shuffle();
      foreach (order[index]) begin
        send_vector(order[index], round);
      end
    end

    // back to back with k rising
    for (int k = 1; k <= KMAX; k++) begin
      send_vector(k, 3);
    end

    // k falling, each after the lane emptied
    for (int k = KMAX; k >= 1; k--) begin
      send_vector(k, 3);
    end

    // same k back to back at full rate
    for (int k = 1; k <= KMAX; k++) begin
      repeat (3) send_vector(k, 3);
    end

    // random mix
    for (int index = 0; index < RANDOM_VECTORS; index++) begin
      send_vector($urandom_range(1, KMAX), $urandom_range(0, 4));
    end

    while (expected_k.size() != 0) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);

    if (vectors_done != vectors_sent) begin
      $error("%0d vectors sent, %0d received", vectors_sent, vectors_done);
      errors++;
    end
    $display("vectors %0d, latency at k 16: %0d cycles", vectors_done, latency_k16);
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
