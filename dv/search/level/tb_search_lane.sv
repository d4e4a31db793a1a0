module tb_search_lane #(
    parameter int KMAX       = 32,
    parameter bit QAM256     = 1'b1,
    parameter bit QAM1024    = 1'b0,
    parameter int LAYERS_MAX = 4,
    parameter bit PRIOR_INPUT = 1'b0
);
  import anp_pkg::*;

  // budget of the levels at K=16, 8 levels or 16, and 8 levels of the prior build
  localparam int LATENCY_BUDGET = (LAYERS_MAX > NUM_LAYERS) ? 324 : (PRIOR_INPUT ? 164 : 156);

  localparam int MAX_VECTORS = 1024;
  localparam int WATCHDOG = 400000;

  logic         clk;
  logic         rst_n;
  logic         disp_lane_valid;
  vec_t         disp_lane_vec;
  dprior_t      disp_lane_prior;
  logic         lane_disp_ready;
  logic         lane_disp_empty;
  logic         lane_llr_valid;
  logic         lane_llr_first;
  logic         lane_llr_last;
  final_t [1:0] lane_llr_entry;
  lctx_t        lane_llr_ctx;

  anp_search_lane #(
      .KMAX      (KMAX),
      .QAM256    (QAM256),
      .QAM1024   (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_lane_valid(disp_lane_valid),
      .disp_lane_vec  (disp_lane_vec),
      .disp_lane_prior(disp_lane_prior),
      .lane_disp_ready(lane_disp_ready),
      .lane_disp_empty(lane_disp_empty),
      .lane_llr_valid (lane_llr_valid),
      .lane_llr_first (lane_llr_first),
      .lane_llr_last  (lane_llr_last),
      .lane_llr_entry (lane_llr_entry),
      .lane_llr_ctx   (lane_llr_ctx)
  );

  logic  [31:0] vector_count [                   1];
  logic  [15:0] vector_info  [         MAX_VECTORS];
  vec_t         vector_data  [         MAX_VECTORS];
  dprior_t      vector_prior [         MAX_VECTORS];
  lctx_t        expect_ctx   [         MAX_VECTORS];
  surv_t        expect_list  [MAX_VECTORS*KMAX_DEF];

  int           cycle;
  int           errors;
  int           vectors_sent;
  int           vectors_done;
  int           expect_index;
  int           out_pair;
  int           take_cycle   [                   $];
  int           take_k       [                   $];
  int           latency_k16;
  bit           sent_k16;
  int           latency_min;
  int           latency_max;

  // the model lists the final entries as full survivor entries
  function automatic final_t final_entry(input surv_t entry);
    final_entry = '{invalid: entry.key.invalid, ped: entry.key.ped, x: entry.pay.x};
  endfunction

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

  // final list against the model
  always @(negedge clk) begin
    if (rst_n && lane_llr_valid) begin
      if (take_k.size() == 0) begin
        $error("output with no vector inside the lane");
        errors++;
      end else begin
        if (lane_llr_first) begin
          int latency;
          latency = cycle - take_cycle[0] - 1;
          if (out_pair != 0) begin
            $error("vector %0d: first flag at pair %0d", vectors_done, out_pair);
            errors++;
          end
          if (lane_llr_ctx !== expect_ctx[vectors_done]) begin
            $error("vector %0d: context %h, expected %h", vectors_done, lane_llr_ctx,
                   expect_ctx[vectors_done]);
            errors++;
          end
          if (take_k[0] == 16) begin
            latency_k16 = latency;
          end
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        for (int side = 0; side < 2; side++) begin
          surv_t expected;
          expected = expect_list[expect_index];
          if (expected.key.invalid ? !lane_llr_entry[side].invalid
              : lane_llr_entry[side] !== final_entry(
                  expected
              )) begin
            $error("vector %0d k %0d position %0d: %h, expected %h", vectors_done, take_k[0],
                   2 * out_pair + side, lane_llr_entry[side], final_entry(expected));
            errors++;
          end
          expect_index++;
        end
        if (lane_llr_last != (out_pair + 1 == (take_k[0] + 1) / 2)) begin
          $error("vector %0d: last flag at pair %0d of k %0d", vectors_done, out_pair, take_k[0]);
          errors++;
        end
        if (lane_llr_last) begin
          void'(take_k.pop_front());
          void'(take_cycle.pop_front());
          out_pair = 0;
          vectors_done++;
        end else begin
          out_pair++;
        end
      end
    end
  end

  initial begin
    string directory;
    int    previous_k;
    if (!$value$plusargs("test_dir=%s", directory)) begin
      directory = ".";
    end
    $readmemh({directory, "/count.hex"}, vector_count);
    $readmemh({directory, "/info.hex"}, vector_info);
    $readmemh({directory, "/vec.hex"}, vector_data);
    $readmemh({directory, "/lctx.hex"}, expect_ctx);
    $readmemh({directory, "/expect.hex"}, expect_list);
    if (PRIOR_INPUT) begin
      $readmemh({directory, "/prior.hex"}, vector_prior);
    end else begin
      foreach (vector_prior[vector]) vector_prior[vector] = '0;
    end

    cycle           = 0;
    errors          = 0;
    vectors_sent    = 0;
    vectors_done    = 0;
    expect_index    = 0;
    out_pair        = 0;
    latency_k16     = -1;
    sent_k16        = 1'b0;
    latency_min     = 1 << 30;
    latency_max     = 0;
    previous_k      = 0;
    rst_n           = 1'b0;
    disp_lane_valid = 1'b0;
    disp_lane_vec   = '0;
    disp_lane_prior = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int vector = 0; vector < int'(vector_count[0]); vector++) begin
      int k;
      int gap;
      k   = int'(vector_info[vector][15:8]);
      gap = int'(vector_info[vector][7:0]);
      repeat (gap) @(negedge clk);

      // a smaller k goes only to an empty lane
      if (k < previous_k) begin
        while (!lane_disp_empty) @(negedge clk);
      end
      disp_lane_valid = 1'b1;
      disp_lane_vec   = vector_data[vector];
      disp_lane_prior = vector_prior[vector];
      while (!lane_disp_ready) @(negedge clk);
      take_cycle.push_back(cycle);
      take_k.push_back(k);
      sent_k16 |= k == 16;
      vectors_sent++;
      previous_k = k;
      @(negedge clk);
      disp_lane_valid = 1'b0;
      disp_lane_vec   = 'x;
      disp_lane_prior = 'x;
    end

    while (vectors_done < vectors_sent) @(negedge clk);
    repeat (4) @(negedge clk);
    if (!lane_disp_empty) begin
      $error("lane not empty at the end");
      errors++;
    end
    $display("lane: %0d vectors, latency from level 0 to the output %0d to %0d cycles",
             vectors_done, latency_min, latency_max);
    $display("lane latency at K=16: %0d cycles", latency_k16);
    if (latency_k16 > LATENCY_BUDGET || (sent_k16 && latency_k16 < 0)) begin
      $error("latency at K=16 is %0d, above the %0d-cycle budget or not measured", latency_k16,
             LATENCY_BUDGET);
      errors++;
    end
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
