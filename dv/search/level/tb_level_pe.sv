module tb_level_pe #(
    parameter int LEVEL       = 0,
    parameter bit QAM256      = 1'b1,
    parameter bit QAM1024     = 1'b0,
    parameter int LAYERS_MAX  = 4,
    parameter bit PRIOR_INPUT = 1'b0
);
  import anp_pkg::*;

  localparam int CHILDREN = (LEVEL < 2) ? CAP_TOP : CAP_LOW;
  localparam int MAX_VECTORS = 1024;
  localparam int MAX_PARENTS = MAX_VECTORS * KMAX_DEF;
  localparam int WATCHDOG = 200000;

  logic                         clk;
  logic                         rst_n;
  logic                         lane_pe_valid;
  logic                         lane_pe_first;
  logic                         lane_pe_last;
  logic        [       K_W-1:0] lane_pe_k;
  lvl_ctx_t                     lane_pe_ctx;
  lvl_parent_t [           1:0] lane_pe_parent;
  logic                         pe_sort_valid;
  logic                         pe_sort_first;
  logic                         pe_sort_last;
  logic        [       K_W-1:0] pe_sort_k;
  surv_t       [2*CHILDREN-1:0] pe_sort_block;

  anp_level_pe #(
      .LEVEL      (LEVEL),
      .CHILDREN   (CHILDREN),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_pe_valid (lane_pe_valid),
      .lane_pe_first (lane_pe_first),
      .lane_pe_last  (lane_pe_last),
      .lane_pe_k     (lane_pe_k),
      .lane_pe_ctx   (lane_pe_ctx),
      .lane_pe_parent(lane_pe_parent),
      .pe_sort_valid (pe_sort_valid),
      .pe_sort_first (pe_sort_first),
      .pe_sort_last  (pe_sort_last),
      .pe_sort_k     (pe_sort_k),
      .pe_sort_block (pe_sort_block)
  );

  logic     [31:0] vector_count [                  1];
  logic     [15:0] vector_info  [        MAX_VECTORS];
  lvl_ctx_t        vector_ctx   [        MAX_VECTORS];
  surv_t           parent_list  [        MAX_PARENTS];
  surv_t           expect_list  [MAX_PARENTS*CAP_TOP];

  int              cycle;
  int              errors;
  int              checked;
  int              blocks_sent;
  int              blocks_seen;
  int              expect_index;
  int              beat_k       [                  $];
  int              beat_first   [                  $];
  int              beat_last    [                  $];
  int              beat_sent    [                  $];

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

  // outputs in order, one block per input beat
  always @(negedge clk) begin
    if (rst_n && pe_sort_valid) begin
      if (beat_k.size() == 0) begin
        $error("block with no beat sent");
        errors++;
      end else begin
        if (cycle - beat_sent[0] != u_dut.LATENCY) begin
          $error("latency %0d, expected %0d", cycle - beat_sent[0], u_dut.LATENCY);
          errors++;
        end
        if (pe_sort_k != K_W'(beat_k[0]) || pe_sort_first != beat_first[0][0]
            || pe_sort_last != beat_last[0][0]) begin
          $error("framing k %0d first %0d last %0d, expected %0d %0d %0d", pe_sort_k,
                 pe_sort_first, pe_sort_last, beat_k[0], beat_first[0], beat_last[0]);
          errors++;
        end
        void'(beat_k.pop_front());
        void'(beat_first.pop_front());
        void'(beat_last.pop_front());
        void'(beat_sent.pop_front());
      end
      for (int column = 0; column < 2 * CHILDREN; column++) begin
        surv_t expected;
        expected = expect_list[expect_index];
        if (expected.key.invalid ? !pe_sort_block[column].key.invalid
            : pe_sort_block[column] !== expected) begin
          $error("block %0d column %0d: %h, expected %h", blocks_seen, column,
                 pe_sort_block[column], expected);
          errors++;
        end
        checked++;
        expect_index++;
      end
      blocks_seen++;
    end
  end

  // the model lists parents as full survivor entries
  function automatic lvl_parent_t parent_entry(input surv_t entry);
    parent_entry = '{invalid: entry.key.invalid, ped: entry.key.ped, pay: entry.pay};
  endfunction

  initial begin
    string directory;
    int    parent_index;
    int    previous_pairs;
    if (!$value$plusargs("test_dir=%s", directory)) begin
      directory = ".";
    end
    $readmemh({directory, "/count.hex"}, vector_count);
    $readmemh({directory, "/info.hex"}, vector_info);
    $readmemh({directory, "/ctx.hex"}, vector_ctx);
    $readmemh({directory, "/parent.hex"}, parent_list);
    $readmemh({directory, "/expect.hex"}, expect_list);

    cycle          = 0;
    errors         = 0;
    checked        = 0;
    blocks_sent    = 0;
    blocks_seen    = 0;
    expect_index   = 0;
    parent_index   = 0;
    previous_pairs = 2;
    rst_n          = 1'b0;
    lane_pe_valid  = 1'b0;
    lane_pe_first  = 1'b0;
    lane_pe_last   = 1'b0;
    lane_pe_k      = '0;
    lane_pe_ctx    = '0;
    lane_pe_parent = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int vector = 0; vector < int'(vector_count[0]); vector++) begin
      int k;
      int pairs;
      int gap;
      k     = int'(vector_info[vector][15:8]);
      gap   = int'(vector_info[vector][7:0]);
      pairs = (k + 1) / 2;

      // a vector follows at least two beats after the previous one started
      if (previous_pairs < 2) begin
        lane_pe_valid = 1'b0;
        @(negedge clk);
      end
      lane_pe_valid = 1'b0;
      repeat (gap) @(negedge clk);

      for (int pair = 0; pair < pairs; pair++) begin
        lane_pe_valid     = 1'b1;
        lane_pe_first     = (pair == 0);
        lane_pe_last      = (pair == pairs - 1);
        lane_pe_k         = K_W'(k);
        lane_pe_ctx       = (pair == 0) ? vector_ctx[vector] : 'x;
        lane_pe_parent[0] = parent_entry(parent_list[parent_index]);
        lane_pe_parent[1] = parent_entry(parent_list[parent_index+1]);
        parent_index += 2;
        beat_k.push_back(k);
        beat_first.push_back(pair == 0);
        beat_last.push_back(pair == pairs - 1);
        beat_sent.push_back(cycle);
        blocks_sent++;
        @(negedge clk);
      end
      previous_pairs = pairs;
    end
    lane_pe_valid = 1'b0;
    lane_pe_ctx   = 'x;

    repeat (u_dut.LATENCY + 4) @(negedge clk);
    if (blocks_seen != blocks_sent) begin
      $error("%0d blocks out, %0d sent", blocks_seen, blocks_sent);
      errors++;
    end
    $display("level %0d: %0d vectors, %0d blocks, %0d candidates checked, latency %0d", LEVEL,
             vector_count[0], blocks_seen, checked, u_dut.LATENCY);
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
