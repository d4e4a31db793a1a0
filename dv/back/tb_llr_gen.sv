module tb_llr_gen #(
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter bit QAM256 = 1'b1,
    parameter bit QAM1024 = 1'b0,
    parameter int LLR_W = 8,
    parameter int LAYERS_MAX = 4,
    parameter bit PRIOR_INPUT = 1'b0
);

  import anp_pkg::*;

  localparam int WATCHDOG = 200000;
  localparam int HEAD_FIELDS = 11 + 2 * LAYERS_MAX;
  localparam int ENTRY_FIELDS = 5 + 2 * LAYERS_MAX;
  localparam int SCALE_FIELD = 3 + 2 * LAYERS_MAX;
  localparam int OUT_BITS = out_bits(QAM1024, LAYERS_MAX);

  typedef logic [OUT_BITS-1:0][LLR_W-1:0] llr_t;

  typedef struct packed {
    result_t res;
    llr_t    llr;
  } expected_t;

  logic          clk;
  logic          rst_n;
  logic          lane_llr_valid;
  logic          lane_llr_first;
  logic          lane_llr_last;
  final_t  [1:0] lane_llr_entry;
  lctx_t         lane_llr_ctx;
  logic          llr_disp_valid;
  result_t       llr_disp_res;
  llr_t          llr_disp_llr;
  logic          llr_disp_code_pop;
  pcode_t        disp_llr_code;

  anp_llr_gen #(
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LLR_W      (LLR_W),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_llr_valid(lane_llr_valid),
      .lane_llr_first(lane_llr_first),
      .lane_llr_last (lane_llr_last),
      .lane_llr_entry(lane_llr_entry),
      .lane_llr_ctx  (lane_llr_ctx),
      .llr_disp_valid(llr_disp_valid),
      .llr_disp_res  (llr_disp_res),
      .llr_disp_llr  (llr_disp_llr),
      .llr_disp_code_pop(llr_disp_code_pop),
      .disp_llr_code (disp_llr_code)
  );

  expected_t expected_queue[$];
  pcode_t    code_queue[$];
  int        code_pops;
  int        prior_vectors;
  int        errors;
  int        checked;
  int        all_clipped;
  int        all_clipped_min;
  int        vectors;
  int        cycle;
  int        file;
  string     test_dir;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic int read_int();
    int value;
    if ($fscanf(file, "%d", value) != 1) begin
      $fatal(1, "vector file ended early");
    end
    return value;
  endfunction

  task automatic read_vector(output int gap, output int pairs, output lctx_t ctx,
                             output final_t entries[$], output expected_t expected,
                             output pcode_t code);
    int head[HEAD_FIELDS];
    int field[ENTRY_FIELDS];
    final_t entry;
    for (int index = 0; index < HEAD_FIELDS; index++) begin
      head[index] = read_int();
    end
    gap        = head[0];
    pairs      = head[1];
    ctx        = '0;
    ctx.layers = LAYERS_W'(head[2]);
    for (int index = 0; index < LAYERS_MAX; index++) begin
      ctx.modulation[index] = mod_e'(head[3+index]);
      ctx.perm[index]       = PERM_W'(head[3+LAYERS_MAX+index]);
    end
    ctx.llr_scale = LLR_SCALE_W'(head[SCALE_FIELD]);
    ctx.llr_clip  = LLR_CLIP_W'(head[SCALE_FIELD+1]);
    ctx.bit_order = head[SCALE_FIELD+2][0];
    ctx.ns_mant   = NSM_W'(head[SCALE_FIELD+3]);
    ctx.ns_exp    = NSE_W'(head[SCALE_FIELD+4]);
    ctx.job_id    = JOB_ID_W'(head[SCALE_FIELD+5]);
    ctx.last      = head[SCALE_FIELD+6][0];
    ctx.pad       = head[SCALE_FIELD+7][0];
    // a prior build's file adds the prior flag and one code per slot
    code          = '0;
    if (PRIOR_INPUT) begin
      ctx.prior_en = read_int() != 0;
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        code.code[slot] = LLR_W_MAX'(read_int());
      end
    end
    entries.delete();
    for (int index = 0; index < 2 * pairs; index++) begin
      for (int position = 0; position < ENTRY_FIELDS; position++) begin
        field[position] = read_int();
      end
      // the parent slot, rank and u_im fields of the file are not driven
      entry         = '0;
      entry.invalid = field[0][0];
      entry.ped     = PED_W'(field[1]);
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        entry.x[layer].re = SYM_W_MAX'(field[4+2*layer]);
        entry.x[layer].im = SYM_W_MAX'(field[5+2*layer]);
      end
      entries.push_back(entry);
    end
    expected = '0;
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      expected.llr[slot] = LLR_W'(read_int());
    end
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      expected.res.hard[slot] = read_int() != 0;
    end
    expected.res.ped_sat    = read_int() != 0;
    expected.res.clip_count = CLIP_COUNT_W'(read_int());
    expected.res.job_id     = ctx.job_id;
    expected.res.last       = ctx.last;
    expected.res.pad        = ctx.pad;
  endtask

  // prior fifo model, its word shows only in the cycle after a read and is noise otherwise
  function automatic pcode_t noise_code();
    for (int slot = 0; slot < NUM_BITS_MAX; slot++) begin
      noise_code.code[slot] = LLR_W_MAX'($urandom);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && llr_disp_code_pop) begin
      code_pops <= code_pops + 1;
      if (code_queue.size() == 0) begin
        $error("prior codes read without a list");
        errors++;
        disp_llr_code <= noise_code();
      end else begin
        disp_llr_code <= code_queue.pop_front();
      end
    end else begin
      disp_llr_code <= noise_code();
    end
  end

  // stimulus changes on the falling edge, the scoreboard samples on the rising edge
  always @(posedge clk) begin
    if (rst_n && llr_disp_valid) begin
      if (expected_queue.size() == 0) begin
        $error("result without a list");
        errors++;
      end else begin
        expected_t expected;
        expected = expected_queue.pop_front();
        if (llr_disp_res !== expected.res || llr_disp_llr !== expected.llr) begin
          errors++;
          $error("vector %0d mismatch", checked);
          for (int slot = 0; slot < OUT_BITS; slot++) begin
            if (llr_disp_llr[slot] !== expected.llr[slot]) begin
              $display("  llr[%0d] got %0d expected %0d", slot, $signed(llr_disp_llr[slot]),
                       $signed(expected.llr[slot]));
            end
          end
          $display("  hard got %h expected %h", llr_disp_res.hard, expected.res.hard);
          $display("  ped_sat got %0d expected %0d, clip_count got %0d expected %0d",
                   llr_disp_res.ped_sat, expected.res.ped_sat, llr_disp_res.clip_count,
                   expected.res.clip_count);
          $display("  job %0d/%0d last %0d/%0d pad %0d/%0d", llr_disp_res.job_id,
                   expected.res.job_id, llr_disp_res.last, expected.res.last, llr_disp_res.pad,
                   expected.res.pad);
        end
        if (expected.res.clip_count == CLIP_COUNT_W'(OUT_BITS)) begin
          all_clipped++;
        end
        checked++;
      end
    end
  end

  task automatic drive_idle();
    lane_llr_valid = 1'b0;
    lane_llr_first = 1'b0;
    lane_llr_last  = 1'b0;
    lane_llr_entry = '1;
    lane_llr_ctx   = '1;
  endtask

  initial begin
    int gap;
    int pairs;
    lctx_t ctx;
    final_t entries[$];
    expected_t expected;
    pcode_t code;

    errors         = 0;
    code_pops      = 0;
    prior_vectors  = 0;
    checked        = 0;
    all_clipped    = 0;
    cycle          = 0;
    rst_n          = 1'b0;
    lane_llr_valid = 1'b0;
    lane_llr_first = 1'b0;
    lane_llr_last  = 1'b0;
    lane_llr_entry = '0;
    lane_llr_ctx   = '0;

    // vectors whose every slot must come out clipped
    if (!$value$plusargs("all_clipped=%d", all_clipped_min)) begin
      all_clipped_min = 0;
    end
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      test_dir = ".";
    end
    file = $fopen({test_dir, "/llr_vectors.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/llr_vectors.txt", test_dir);
    end
    vectors = read_int();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int vector = 0; vector < vectors; vector++) begin
      read_vector(gap, pairs, ctx, entries, expected, code);
      if (gap > 0) begin
        drive_idle();
        repeat (gap) @(negedge clk);
      end
      expected_queue.push_back(expected);
      if (PRIOR_INPUT) begin
        code_queue.push_back(code);
        prior_vectors += int'(ctx.prior_en);
      end
      for (int pair = 0; pair < pairs; pair++) begin
        lane_llr_valid    = 1'b1;
        lane_llr_first    = pair == 0;
        lane_llr_last     = pair == pairs - 1;
        lane_llr_entry[0] = entries[2*pair];
        lane_llr_entry[1] = entries[2*pair+1];
        // the context is only valid with the first pair
        lane_llr_ctx      = (pair == 0) ? ctx : ~ctx;
        @(negedge clk);
      end
    end
    drive_idle();
    $fclose(file);

    repeat (20) @(posedge clk);
    if (expected_queue.size() != 0) begin
      $error("%0d results missing", expected_queue.size());
      errors++;
    end
    if (checked != vectors) begin
      $error("checked %0d of %0d vectors", checked, vectors);
      errors++;
    end
    $display("%0d vectors checked, %0d with all %0d slots clipped", checked, all_clipped, OUT_BITS);
    if (PRIOR_INPUT) begin
      $display("%0d prior vectors, %0d prior fifo reads", prior_vectors, code_pops);
      if (code_pops != vectors || prior_vectors == 0) begin
        $error("%0d prior fifo reads for %0d vectors, %0d with priors", code_pops, vectors,
               prior_vectors);
        errors++;
      end
    end else if (code_pops != 0) begin
      $error("prior fifo read in a build without priors");
      errors++;
    end
    if (all_clipped < all_clipped_min) begin
      $error("%0d vectors had every slot clipped, %0d expected at least", all_clipped,
             all_clipped_min);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
