module anp_skid_tb #(
    parameter int WIDTH  = 24,
    parameter int CYCLES = 20000
);

  localparam int PHASE_CYCLES = 400;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] expected[$];
  bit in_taken = 1'b0;
  int errors = 0;
  int transfers = 0;
  int watchdog = 0;
  int in_percent = 50;
  int out_percent = 50;
  bit full_rate = 1'b0;
  int full_rate_cycles = 0;
  int full_rate_total = 0;

  anp_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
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
      if (expected.size() > 2) begin
        $error("%0d words held, the buffer has two entries", expected.size());
        errors++;
      end

      // every cycle moves a word at full rate
      if (full_rate) begin
        full_rate_cycles++;
        full_rate_total++;
        if (full_rate_cycles > 2 && !(in_ready && out_valid)) begin
          $error("stall at full rate");
          errors++;
        end
      end else begin
        full_rate_cycles = 0;
      end
    end
  end

  // stimulus on the falling edge
  initial begin
    // drive a real falling edge on rst_n, so that a random start state is reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // an offer is held until taken
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (in_taken) begin
        in_valid = 1'b0;
        in_taken = 1'b0;
      end
      if (cycle % PHASE_CYCLES == 0) begin
        in_percent  = 10 + 45 * int'($urandom_range(0, 2));
        out_percent = 10 + 45 * int'($urandom_range(0, 2));
        full_rate   = (in_percent == 100 && out_percent == 100);
      end
      if (!in_valid && $urandom_range(0, 99) < in_percent) begin
        in_valid = 1'b1;
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(0, 99) < out_percent);
    end

    $display("%0d transfers", transfers);
    if (transfers < CYCLES / 10 || full_rate_total == 0) begin
      $error("weak run: %0d transfers, %0d cycles at full rate", transfers, full_rate_total);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > CYCLES + 100) $fatal(1, "watchdog expired");
  end

endmodule
