module tb_dispatch #(
    parameter int NUM_LANES = 2,
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter bit QAM256 = 1'b1,
    parameter bit QAM1024 = 1'b0,
    parameter int LLR_W = 8,
    parameter int VECTORS = 3000,
    parameter int LAYERS_MAX = 4,
    parameter int LANE_LATENCY = 12,
    parameter int PHASE_CYCLES = 400,
    parameter bit FILL_STOP = 1'b0,
    parameter bit PRIOR_INPUT = 1'b0,
    parameter bit LANE_STOP = 1'b0
);

  import anp_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int SEQ_W = 32;
  localparam int OUT_BITS = out_bits(QAM1024, LAYERS_MAX);
  // result entries a lane, interface specification
  localparam int DEPTH = (LAYERS_MAX > 4) ? 256 : 64;
  localparam logic [NUM_BITS_MAX-1:0] SLOT_MASK = slot_mask(QAM256, QAM1024, LAYERS_MAX);

  typedef logic [OUT_BITS-1:0][LLR_W-1:0] llr_t;

  logic                    clk;
  logic                    rst_n;
  logic                    rot_disp_valid;
  logic                    disp_rot_ready;
  vec_t                    rot_disp_vec;
  dprior_t                 rot_disp_prior;
  pcode_t                  rot_disp_code;
  dprior_t                 disp_lane_prior;
  logic    [NUM_LANES-1:0] llr_disp_code_pop;
  pcode_t  [NUM_LANES-1:0] disp_llr_code;
  logic    [NUM_LANES-1:0] disp_lane_valid;
  vec_t                    disp_lane_vec;
  logic    [NUM_LANES-1:0] lane_disp_ready;
  logic    [NUM_LANES-1:0] lane_disp_empty;
  logic    [NUM_LANES-1:0] llr_disp_valid;
  result_t [NUM_LANES-1:0] llr_disp_res;
  llr_t    [NUM_LANES-1:0] llr_disp_llr;
  logic                    disp_pack_valid;
  logic                    pack_disp_ready;
  result_t                 disp_pack_res;
  llr_t                    disp_pack_llr;

  anp_dispatch #(
      .NUM_LANES  (NUM_LANES),
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LLR_W      (LLR_W),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_disp_valid (rot_disp_valid),
      .disp_rot_ready (disp_rot_ready),
      .rot_disp_vec   (rot_disp_vec),
      .rot_disp_prior (rot_disp_prior),
      .rot_disp_code  (rot_disp_code),
      .disp_lane_valid(disp_lane_valid),
      .disp_lane_vec  (disp_lane_vec),
      .disp_lane_prior(disp_lane_prior),
      .lane_disp_ready(lane_disp_ready),
      .lane_disp_empty(lane_disp_empty),
      .llr_disp_valid (llr_disp_valid),
      .llr_disp_res   (llr_disp_res),
      .llr_disp_llr   (llr_disp_llr),
      .llr_disp_code_pop(llr_disp_code_pop),
      .disp_llr_code  (disp_llr_code),
      .disp_pack_valid(disp_pack_valid),
      .pack_disp_ready(pack_disp_ready),
      .disp_pack_res  (disp_pack_res),
      .disp_pack_llr  (disp_pack_llr)
  );

  int errors;
  int cycle;
  int received;
  int sent;
  int stalled_cycles;
  int held_cycles;
  int empty_waits;
  int lane_vectors[NUM_LANES];
  int k_down_dispatches;
  int most_outstanding;
  int most_stored[NUM_LANES];
  int most_codes[NUM_LANES];
  int code_reads[NUM_LANES];
  int code_runs;
  int code_meets;
  logic lane_stop_q;
  logic lane_stop_done_q;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired after %0d cycles, %0d of %0d results", cycle, received, VECTORS);
    end
  end

  // a vector carries its input sequence number in z[0].re
  function automatic int unsigned seq_of_vec(input vec_t vec);
    return int'(unsigned'(vec.z[0].re));
  endfunction

  // the sequence number rides in the hard bits of the slots every build keeps, and its
  // inverse in the kept slots past the 32nd
  function automatic logic [NUM_BITS_MAX-1:0] spread_seq(input int unsigned seq);
    int unsigned kept;
    kept = 0;
    spread_seq = '0;
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      if (SLOT_MASK[slot]) begin
        spread_seq[slot] = (kept < 32) ? seq[kept%32] : !seq[kept%32];
        kept++;
      end
    end
  endfunction

  function automatic int unsigned seq_of_res(input result_t res);
    int unsigned kept;
    kept = 0;
    seq_of_res = 0;
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      if (SLOT_MASK[slot] && kept < 32) begin
        seq_of_res[kept] = res.hard[slot];
        kept++;
      end
    end
  endfunction

  // llrs and clip count drawn from the sequence number
  function automatic llr_t llr_of_seq(input int unsigned seq);
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      llr_of_seq[slot] = LLR_W'(seq * 37 + slot * 11 + (seq >> 3));
    end
  endfunction

  function automatic llr_t kept_llr(input llr_t llr);
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      kept_llr[slot] = (SOFT_OUTPUT && SLOT_MASK[slot]) ? llr[slot] : '0;
    end
  endfunction

  function automatic logic [CLIP_COUNT_W-1:0] clip_of_seq(input int unsigned seq);
    return CLIP_COUNT_W'(seq % (OUT_BITS + 1));
  endfunction

  // prior codes drawn from the sequence number, noise above LLR_W in the slots no build keeps
  function automatic pcode_t code_of_seq(input int unsigned seq);
    logic [LLR_W-1:0] code;
    for (int slot = 0; slot < NUM_BITS_MAX; slot++) begin
      code = LLR_W'(seq * 29 + slot * 13 + (seq >> 2) * slot);
      code_of_seq.code[slot] = SLOT_MASK[slot] ? LLR_W_MAX'($signed(code)) : LLR_W_MAX'(seq + slot);
    end
  endfunction

  // what the prior fifo gives back, zero in a build without priors
  function automatic pcode_t kept_code(input pcode_t code);
    kept_code = '0;
    for (int slot = 0; slot < NUM_BITS_MAX; slot++) begin
      if (PRIOR_INPUT && SLOT_MASK[slot]) begin
        kept_code.code[slot] = code.code[slot];
      end
    end
  endfunction

  function automatic dprior_t prior_of_seq(input int unsigned seq);
    logic [$bits(dprior_t)-1:0] bits;
    for (int position = 0; position < $bits(dprior_t); position++) begin
      bits[position] = ((seq * 31 + position * 7) % 5) < 2;
    end
    return dprior_t'(bits);
  endfunction

  function automatic int blocks(input int k);
    return (k + 1) / 2;
  endfunction

  // lane models, in order, with a K-dependent latency that differs per lane
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    int      due_queue      [$];
    result_t result_queue   [$];
    int      last_k;
    int      next_ready;
    int      due_last;
    logic    empty_q;
    logic    result_valid_q;
    result_t result_q;
    llr_t    llr_q;
    pcode_t  code_queue     [$];
    logic    code_pop_q;
    logic    code_check_q;
    pcode_t  code_expected_q;
    int      code_fill;

    // every output of the model changes only through nonblocking assignments
    assign lane_disp_empty[lane] = empty_q;
    assign lane_disp_ready[lane] = rst_n && (cycle >= next_ready);
    assign llr_disp_valid[lane]  = result_valid_q;
    assign llr_disp_res[lane]    = result_q;
    assign llr_disp_llr[lane]    = llr_q;
    assign llr_disp_code_pop[lane] = code_pop_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        due_queue.delete();
        result_queue.delete();
        code_queue.delete();
        code_fill = 0;
        code_pop_q     <= 1'b0;
        code_check_q   <= 1'b0;
        last_k = 0;
        next_ready     <= 0;
        due_last       <= 0;
        empty_q        <= 1'b1;
        result_valid_q <= 1'b0;
      end else begin
        result_valid_q <= 1'b0;
        code_pop_q     <= 1'b0;
        code_check_q   <= code_pop_q;
        // the word read in the last cycle shows now
        if (code_check_q && disp_llr_code[lane] != code_expected_q) begin
          $error("lane %0d prior codes %h, expected %h", lane, disp_llr_code[lane], code_expected_q);
          errors++;
        end
        if (code_pop_q) begin
          code_expected_q <= code_queue.pop_front();
          code_reads[lane]++;
          code_fill--;
          if (code_check_q) begin
            code_runs++;
          end
          if (disp_lane_valid[lane]) begin
            code_meets++;
          end
        end
        if (!lane_stop_q && due_queue.size() != 0 && due_queue[0] <= cycle) begin
          void'(due_queue.pop_front());
          code_pop_q     <= PRIOR_INPUT;
          result_valid_q <= 1'b1;
          llr_q          <= llr_of_seq(seq_of_res(result_queue[0]));
          result_q       <= result_queue.pop_front();
        end
        if (disp_lane_valid[lane]) begin
          int k;
          int due;
          result_t res;
          k = int'(disp_lane_vec.ctx.k);
          if (!lane_disp_ready[lane]) begin
            $error("lane %0d took a vector while not ready", lane);
            errors++;
          end
          if (k < last_k && due_queue.size() != 0) begin
            $error("lane %0d took K %0d after K %0d while busy", lane, k, last_k);
            errors++;
          end
          if (k < last_k) begin
            k_down_dispatches++;
          end
          last_k = k;
          next_ready <= cycle + ((blocks(k) > 2) ? blocks(k) : 2);
          due = cycle + LANE_LATENCY + 9 * lane + (4 + 2 * lane) * blocks(k) + $urandom_range(0, 3);
          if (due <= due_last) begin
            due = due_last + 1;
          end
          due_last <= due;
          res            = '0;
          res.hard       = spread_seq(seq_of_vec(disp_lane_vec));
          res.job_id     = disp_lane_vec.ctx.job_id;
          res.last       = disp_lane_vec.ctx.last;
          res.pad        = disp_lane_vec.ctx.pad;
          res.clip_count = clip_of_seq(seq_of_vec(disp_lane_vec));
          due_queue.push_back(due);
          result_queue.push_back(res);
          lane_vectors[lane]++;
          if (disp_lane_prior != (PRIOR_INPUT ? prior_of_seq(seq_of_vec(disp_lane_vec)) : '0)) begin
            $error("lane %0d took priors %h with vector %0d", lane, disp_lane_prior,
                   seq_of_vec(disp_lane_vec));
            errors++;
          end
          if (PRIOR_INPUT) begin
            code_queue.push_back(kept_code(code_of_seq(seq_of_vec(disp_lane_vec))));
            code_fill++;
            if (code_fill > most_codes[lane]) begin
              most_codes[lane] = code_fill;
            end
          end
        end
        empty_q <= due_queue.size() == 0;
      end
    end
  end

  // a build without priors drives zero codes and priors
  always @(posedge clk) begin
    if (rst_n && !PRIOR_INPUT && (disp_llr_code != '0 || disp_lane_prior != '0)) begin
      $error("prior outputs not zero in a build without priors");
      errors++;
    end
  end

  // scoreboard, the expected order is the input order
  always @(posedge clk) begin
    if (rst_n && disp_pack_valid && pack_disp_ready) begin
      if (seq_of_res(disp_pack_res) != received) begin
        $error("result %0d arrived as number %0d", seq_of_res(disp_pack_res), received);
        errors++;
      end
      if (disp_pack_res.job_id != JOB_ID_W'(received * 7)) begin
        $error("result %0d carries job id %0d", received, disp_pack_res.job_id);
        errors++;
      end
      if (disp_pack_res.hard & ~SLOT_MASK) begin
        $error("result %0d has hard bits in reserved slots", received);
        errors++;
      end
      if (disp_pack_res.hard != spread_seq(received)) begin
        $error("result %0d carries hard bits %h", received, disp_pack_res.hard);
        errors++;
      end
      if (disp_pack_res.clip_count != (SOFT_OUTPUT ? clip_of_seq(received) : '0)) begin
        $error("result %0d carries clip count %0d", received, disp_pack_res.clip_count);
        errors++;
      end
      if (disp_pack_llr != kept_llr(llr_of_seq(received))) begin
        $error("result %0d carries llrs %h", received, disp_pack_llr);
        errors++;
      end
      received <= received + 1;
    end
    if (rst_n && disp_pack_valid && !pack_disp_ready) begin
      held_cycles <= held_cycles + 1;
    end
    if (sent - received > most_outstanding) begin
      most_outstanding <= sent - received;
    end
    if (rst_n && rot_disp_valid && !disp_rot_ready) begin
      stalled_cycles <= stalled_cycles + 1;
    end
  end

  // fill level of each result fifo, read from the design
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_fill
    always @(posedge clk) begin
      if (rst_n && int'(u_dut.stored_q[lane]) > most_stored[lane]) begin
        most_stored[lane] <= int'(u_dut.stored_q[lane]);
      end
    end
  end

  // the source changes on the falling edge and learns of a handshake from this flag
  logic rot_taken;
  always @(posedge clk) begin
    rot_taken <= rot_disp_valid && disp_rot_ready;
  end

  // with FILL_STOP, the output stops once halfway until the source has stalled for 1000 cycles,
  // which only spent credits can do, so that every result fifo fills
  int   stall_run;
  logic fill_stop_q;
  logic fill_stop_done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_run        <= 0;
      fill_stop_q      <= 1'b0;
      fill_stop_done_q <= 1'b0;
    end else begin
      stall_run <= (rot_disp_valid && !disp_rot_ready) ? stall_run + 1 : 0;
      if (FILL_STOP && !fill_stop_done_q && sent == VECTORS / 2) begin
        fill_stop_q      <= 1'b1;
        fill_stop_done_q <= 1'b1;
      end else if (fill_stop_q && stall_run >= 1000) begin
        fill_stop_q <= 1'b0;
      end
    end
  end

  // with LANE_STOP, the lanes hold their results once, from the first time after a quarter of the
  // vectors that every lane is empty, until the source has stalled for 1000 cycles, so that every
  // vector a lane holds has its prior codes waiting
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_stop_q      <= 1'b0;
      lane_stop_done_q <= 1'b0;
    end else if (LANE_STOP && !lane_stop_done_q && sent >= VECTORS / 4 && &lane_disp_empty) begin
      lane_stop_q      <= 1'b1;
      lane_stop_done_q <= 1'b1;
    end else if (lane_stop_q && stall_run >= 1000) begin
      lane_stop_q <= 1'b0;
    end
  end

  // output backpressure in phases: free, random, and long stops
  int phase;
  always @(posedge clk) begin
    if (!rst_n) begin
      pack_disp_ready <= 1'b0;
      phase <= 0;
    end else if (fill_stop_q) begin
      pack_disp_ready <= 1'b0;
    end else if (lane_stop_q) begin
      // ready while the lanes are stopped, or results held in the result fifos keep credits that
      // the prior fifos need to fill
      pack_disp_ready <= 1'b1;
    end else begin
      if ($urandom_range(0, PHASE_CYCLES - 1) == 0) begin
        phase <= $urandom_range(0, 3);
      end
      case (phase)
        0: pack_disp_ready <= 1'b1;
        1: pack_disp_ready <= $urandom_range(0, 1) == 1;
        2: pack_disp_ready <= $urandom_range(0, 7) == 0;
        default: pack_disp_ready <= 1'b0;
      endcase
    end
  end

  // vector source, holds each vector until it is taken
  function automatic int pick_k(input int previous);
    int choice;
    choice = $urandom_range(0, 9);
    if (choice < 5) begin
      return previous;
    end
    case ($urandom_range(
        0, 6
    ))
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 8;
      4: return 16;
      5: return 32;
      default: return $urandom_range(1, 32);
    endcase
  endfunction

  initial begin
    int   k;
    int   prev_k;
    vec_t vec;

    errors            = 0;
    cycle             = 0;
    received          = 0;
    sent              = 0;
    stalled_cycles    = 0;
    held_cycles       = 0;
    empty_waits       = 0;
    k_down_dispatches = 0;
    code_runs         = 0;
    code_meets        = 0;
    most_outstanding  = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_vectors[lane] = 0;
      most_stored[lane]  = 0;
      most_codes[lane]   = 0;
      code_reads[lane]   = 0;
    end
    rst_n          = 1'b0;
    rot_disp_valid = 1'b0;
    rot_disp_vec   = '0;
    rot_disp_prior = '0;
    rot_disp_code  = '0;
    prev_k         = 16;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < VECTORS; index++) begin
      // K holds while the lanes are stopped, so that only credits stop the source
      k = lane_stop_q ? prev_k : pick_k(prev_k);
      prev_k = k;
      vec = '0;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        vec.z[layer].re = Z_W'($urandom);
        vec.z[layer].im = Z_W'($urandom);
      end
      vec.z[0].re    = Z_W'(index);
      vec.ctx.k      = K_W'(k);
      vec.ctx.job_id = JOB_ID_W'(index * 7);
      vec.ctx.last   = $urandom_range(0, 15) == 0;
      vec.ctx.pad    = $urandom_range(0, 31) == 0;
      vec.ctx.layers = LAYERS_W'(LAYERS_MAX);
      rot_disp_valid = 1'b1;
      rot_disp_vec   = vec;
      rot_disp_prior = prior_of_seq(index);
      rot_disp_code  = code_of_seq(index);
      @(negedge clk);
      while (!rot_taken) begin
        @(negedge clk);
      end
      sent++;
      // the source pauses until the lanes have emptied and stopped
      if (LANE_STOP && !lane_stop_done_q && sent >= VECTORS / 4) begin
        rot_disp_valid = 1'b0;
        while (!lane_stop_q) begin
          @(negedge clk);
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        rot_disp_valid = 1'b0;
        rot_disp_vec   = '1;
        rot_disp_prior = '1;
        rot_disp_code  = '1;
        repeat ($urandom_range(1, 6)) @(negedge clk);
      end
    end
    rot_disp_valid = 1'b0;

    wait (received == VECTORS);
    repeat (50) @(posedge clk);

    $display("sent %0d received %0d, source stalled %0d cycles, output held %0d cycles", sent,
             received, stalled_cycles, held_cycles);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      $display("lane %0d took %0d vectors, result fifo held %0d at most", lane, lane_vectors[lane],
               most_stored[lane]);
    end
    $display("K fell %0d times at a dispatch, at most %0d vectors outstanding", k_down_dispatches,
             most_outstanding);
    // credits cover the lane fifos, and two more results wait at the output
    if (most_outstanding < DEPTH * NUM_LANES || most_outstanding > DEPTH * NUM_LANES + 3) begin
      $error("%0d vectors outstanding at most, credits not used up or exceeded", most_outstanding);
      errors++;
    end
    if (PRIOR_INPUT) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        $display("lane %0d prior fifo held %0d at most, %0d reads", lane, most_codes[lane],
                 code_reads[lane]);
        if (code_reads[lane] != lane_vectors[lane]) begin
          $error("lane %0d read %0d prior words for %0d vectors", lane, code_reads[lane],
                 lane_vectors[lane]);
          errors++;
        end
        if (most_codes[lane] != DEPTH) begin
          $error("lane %0d prior fifo held %0d at most, not its %0d", lane, most_codes[lane],
                 DEPTH);
          errors++;
        end
      end
      $display("%0d reads in consecutive cycles, %0d beside a write", code_runs, code_meets);
      if (code_runs == 0 || code_meets == 0) begin
        $error("prior fifo reads not back to back or beside a write");
        errors++;
      end
    end
    if (most_stored[0] != DEPTH) begin
      $error("result fifo of lane 0 held %0d at most, not its %0d", most_stored[0], DEPTH);
      errors++;
    end
    if (received != VECTORS) begin
      $error("%0d results lost", VECTORS - received);
      errors++;
    end
    if (disp_pack_valid) begin
      $error("extra result after the last one");
      errors++;
    end
    if (stalled_cycles == 0 || held_cycles == 0 || k_down_dispatches == 0) begin
      $error("backpressure or K changes were not exercised");
      errors++;
    end
    if (NUM_LANES > 1 && lane_vectors[NUM_LANES-1] == 0) begin
      $error("lane 1 was never used");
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
