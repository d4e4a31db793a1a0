module anp_input_stage_tb #(
    parameter int WIDTH  = 24,
    parameter int DEPTH  = 2,
    parameter bit SPACED = 1'b0,
    parameter int CYCLES = 20000
);

  localparam int PHASE_CYCLES = 300;
  localparam int RESET_EVERY = 2500;

  logic clk;
  logic rst_n;
  logic enable;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic out_behind;

  logic [WIDTH-1:0] expected[$];
  bit in_taken = 1'b0;
  bit expect_ready = 1'b0;
  bit released = 1'b0;
  bit reset_seen = 1'b0;
  bit drop_offer = 1'b0;
  int errors = 0;
  int transfers = 0;
  int resets = 0;
  int short_resets = 0;
  int in_percent = 50;
  int out_percent = 50;
  int enable_percent = 100;
  bit full_rate = 1'b0;
  int full_rate_cycles = 0;
  int full_rate_total = 0;
  int full_rate_moves = 0;
  int most_held = 0;

  anp_input_stage #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .SPACED(SPACED)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_behind(out_behind)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // a reset pulse can fall between two edges. The stimulus drops its offer on this flag and
  // never reads rst_n, because rst_n rises on the falling edge on which the stimulus runs.
  always @(negedge rst_n) begin
    reset_seen = 1'b1;
    drop_offer = 1'b1;
  end

  // scoreboard and ready model from the ports alone
  always @(posedge clk) begin
    if (!rst_n || !released || reset_seen) begin
      if (in_ready !== 1'b0) begin
        $error("in_ready %b %s", in_ready, rst_n ? "in the cycle reset is released" : "in reset");
        errors++;
      end
      expected.delete();
      expect_ready = rst_n && enable;
      released = rst_n;
      reset_seen = !rst_n;
      full_rate_cycles = 0;
    end else begin
      if (in_ready !== expect_ready) begin
        $error("in_ready %b, expected %b with %0d held", in_ready, expect_ready, expected.size());
        errors++;
      end
      if (out_valid !== (expected.size() != 0)) begin
        $error("out_valid %b with %0d held", out_valid, expected.size());
        errors++;
      end
      if (out_behind !== (expected.size() > 1)) begin
        $error("out_behind %b with %0d held", out_behind, expected.size());
        errors++;
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("output with nothing sent");
          errors++;
        end else begin
          if (out_data !== expected[0]) begin
            $error("transfer %0d: data %h, expected %h", transfers, out_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
        transfers++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        in_taken = 1'b1;
      end
      if (expected.size() > DEPTH) begin
        $error("%0d beats held, the stage has %0d entries", expected.size(), DEPTH);
        errors++;
      end
      if (expected.size() > most_held) begin
        most_held = expected.size();
      end
      expect_ready = enable && (expected.size() < DEPTH) && !(SPACED && in_valid && in_ready);

      // one beat a cycle with two entries, one every other cycle with one or when spaced
      if (full_rate) begin
        full_rate_cycles++;
        if (full_rate_cycles > 4) begin
          full_rate_total++;
          if (in_valid && in_ready) full_rate_moves++;
        end
      end else begin
        full_rate_cycles = 0;
      end
    end
  end

  // a reset with beats in flight, asserted away from the clock edge
  initial begin
    forever begin
      repeat (RESET_EVERY + int'($urandom_range(0, 200))) @(posedge clk);
      #2 rst_n = 1'b0;
      resets++;

      // every other one falls and rises between two rising edges
      if (resets % 2 == 1) begin
        short_resets++;
        @(negedge clk);
      end else begin
        repeat (int'($urandom_range(2, 4))) @(negedge clk);
      end
      rst_n = 1'b1;
    end
  end

  // stimulus on the falling edge
  initial begin
    // drive a real falling edge on rst_n, so that a random start state is reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    enable    = 1'b1;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // an offer is held until taken, and dropped by a reset
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (in_taken || drop_offer) begin
        in_valid   = 1'b0;
        in_taken   = 1'b0;
        drop_offer = 1'b0;
      end
      if (cycle % PHASE_CYCLES == 0) begin
        in_percent = 10 + 45 * int'($urandom_range(0, 2));
        out_percent = 10 + 45 * int'($urandom_range(0, 2));
        enable_percent = ($urandom_range(0, 3) == 0) ? 70 : 100;
        full_rate = (in_percent == 100 && out_percent == 100 && enable_percent == 100);
      end
      if (!in_valid && $urandom_range(0, 99) < in_percent) begin
        in_valid = 1'b1;
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(0, 99) < out_percent);
      enable = ($urandom_range(0, 99) < enable_percent);
    end

    $display("%0d transfers, %0d resets (%0d short), %0d of %0d cycles moved a beat at full rate",
             transfers, resets, short_resets, full_rate_moves, full_rate_total);
    $display("%0d beats held at most", most_held);
    if (transfers < CYCLES / 10 || resets < 2 || short_resets < 1 || full_rate_total < 50 ||
        most_held != DEPTH) begin
      $error("weak run: %0d transfers, %0d resets (%0d short), %0d cycles at full rate, %0d held",
             transfers, resets, short_resets, full_rate_total, most_held);
      errors++;
    end
    if (full_rate_moves * ((DEPTH == 1 || SPACED) ? 2 : 1) < full_rate_total - 1) begin
      $error("full rate: %0d beats in %0d cycles", full_rate_moves, full_rate_total);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
