module anp_fifo_tb #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 500;

  logic clk;
  logic rst_n;
  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  logic [WIDTH-1:0] expected[$];
  bit push_taken = 1'b0;
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_cycles = 0;
  int empty_cycles = 0;
  int watchdog = 0;
  int push_percent = 50;
  int pop_percent = 50;

  anp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
      if (count != COUNT_WIDTH'(expected.size())) begin
        $error("count %0d, expected %0d", count, expected.size());
        errors++;
      end
      if (count == COUNT_WIDTH'(DEPTH)) full_cycles++;
      if (count == '0) empty_cycles++;
      if (pop_valid && pop_ready) begin
        if (expected.size() == 0) begin
          $error("pop from an empty fifo");
          errors++;
        end else if (pop_data !== expected[0]) begin
          $error("pop %0d: data %h, expected %h", pops, pop_data, expected[0]);
          errors++;
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
        pops++;
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
        push_taken = 1'b1;
        pushes++;
      end
    end
  end

  // stimulus on the falling edge
  initial begin
    // drive a real falling edge on rst_n, so that a random start state is reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    push_valid = 1'b0;
    push_data  = '0;
    pop_ready  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // an offer is held until taken
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (push_taken) begin
        push_valid = 1'b0;
        push_taken = 1'b0;
      end
      if (cycle % PHASE_CYCLES == 0) begin
        push_percent = 10 + 40 * int'($urandom_range(0, 2));
        pop_percent  = 10 + 40 * int'($urandom_range(0, 2));
      end
      if (!push_valid && $urandom_range(0, 99) < push_percent) begin
        push_valid = 1'b1;
        push_data  = random_word();
      end
      pop_ready = ($urandom_range(0, 99) < pop_percent);
    end

    if (full_cycles == 0 || empty_cycles == 0 || pops < CYCLES / 10) begin
      $error("weak run: %0d full cycles, %0d empty cycles, %0d pops", full_cycles, empty_cycles,
             pops);
      errors++;
    end
    $display("%0d pushes, %0d pops, %0d full cycles, %0d empty cycles", pushes, pops, full_cycles,
             empty_cycles);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > CYCLES + 100) $fatal(1, "watchdog expired");
  end

endmodule
