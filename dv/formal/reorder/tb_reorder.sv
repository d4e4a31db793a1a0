module tb_reorder #(
    parameter int NUM_LANES = 2,
    parameter int DEPTH = anp_pkg::RESULT_DEPTH,
    parameter int LANE_LATENCY = 8,
    parameter int READY_GAP = 4,
    parameter int CYCLES = 20000
);

  import anp_pkg::*;

  localparam int WATCHDOG = CYCLES + 5000;

  logic                 clk;
  logic                 rst_n;
  logic                 rot_valid_in;
  logic [      K_W-1:0] rot_k_in;
  logic [NUM_LANES-1:0] lane_ready_in;
  logic [NUM_LANES-1:0] lane_done_in;
  logic                 pack_ready_in;
  logic                 watch_in;

  anp_reorder_formal #(
      .NUM_LANES   (NUM_LANES),
      .DEPTH       (DEPTH),
      .LANE_LATENCY(LANE_LATENCY),
      .READY_GAP   (READY_GAP)
  ) u_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .rot_valid_in (rot_valid_in),
      .rot_k_in     (rot_k_in),
      .lane_ready_in(lane_ready_in),
      .lane_done_in (lane_done_in),
      .pack_ready_in(pack_ready_in),
      .watch_in     (watch_in)
  );

  int errors;
  int cycle;
  int accepted;
  int released;
  int idle;
  int most_outstanding;
  bit draining;

  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = !clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog at cycle %0d, %0d accepted, %0d released", cycle, accepted, released);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.accept) begin
        accepted <= accepted + 1;
      end
      if (u_harness.out_fire) begin
        released <= released + 1;
      end
      if (int'(u_harness.outstanding_q) > most_outstanding) begin
        most_outstanding <= int'(u_harness.outstanding_q);
      end
    end
  end

  // random traffic, with bursts of output stall up to the allowed gap. At the highest bias the
  // output is ready only at the gap, slower than the lanes, so that the result queues fill.
  task automatic drive();
    int stall_bias;
    stall_bias = 0;
    forever begin
      @(negedge clk);
      if (cycle % 500 == 0) begin
        stall_bias = $urandom_range(0, 4);
      end
      rot_valid_in = !draining && ($urandom_range(0, 9) < 7);
      rot_k_in = K_W'($urandom_range(1, 4));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_ready_in[lane] = $urandom_range(0, 3) != 0;
        lane_done_in[lane]  = $urandom_range(0, 9) < 2;
      end
      pack_ready_in = (idle >= READY_GAP - 1) || ($urandom_range(0, 3) >= stall_bias);
      idle = pack_ready_in ? 0 : idle + 1;
      watch_in = $urandom_range(0, 1);
    end
  endtask

  initial begin
    errors = 0;
    accepted = 0;
    released = 0;
    idle = 0;
    most_outstanding = 0;
    draining = 1'b0;
    rot_valid_in = 1'b0;
    rot_k_in = K_W'(1);
    lane_ready_in = '0;
    lane_done_in = '0;
    pack_ready_in = 1'b1;
    watch_in = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      drive();
    join_none

    repeat (CYCLES) @(posedge clk);
    draining = 1'b1;
    repeat (2000) @(posedge clk);

    if (accepted == 0 || accepted != released) begin
      $error("accepted %0d, released %0d", accepted, released);
      errors++;
    end
    if (u_harness.outstanding_q != '0) begin
      $error("%0d results still outstanding", u_harness.outstanding_q);
      errors++;
    end
    if (most_outstanding < NUM_LANES * DEPTH) begin
      $error("queues never filled, at most %0d outstanding", most_outstanding);
      errors++;
    end
    if (u_harness.u_chk.failures != 0) begin
      $error("%0d assertion failures", u_harness.u_chk.failures);
      errors++;
    end

    $display("%0d vectors, at most %0d outstanding", accepted, most_outstanding);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

bind anp_reorder_formal anp_reorder_chk #(
    .NUM_LANES(NUM_LANES),
    .TAG_W    (TAG_W),
    .COUNT_W  (COUNT_W),
    .AHEAD    (AHEAD),
    .BOUND    (BOUND)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .accept         (accept),
    .accept_seq_q   (accept_seq_q),
    .disp_pack_valid(disp_pack_valid),
    .pack_disp_ready(pack_disp_ready),
    .out_tag        (out_tag),
    .release_seq_q  (release_seq_q),
    .outstanding_q  (outstanding_q),
    .lane_overflow  (lane_overflow)
);
