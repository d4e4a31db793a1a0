module anp_reset_sync_tb #(
    parameter int STAGES = 2,
    parameter int PULSES = 200
);

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  int   errors = 0;
  int   watchdog = 0;

  anp_reset_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // release and assert away from the rising edge
  initial begin
    rst_n = 1'b0;
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      @(negedge clk);
      #($urandom_range(1, 4));
      if (rst_sync_n !== 1'b0) begin
        $error("output not asserted during reset");
        errors++;
      end
      rst_n = 1'b1;
      for (int edge_count = 0; edge_count < STAGES; edge_count++) begin
        if (rst_sync_n !== 1'b0) begin
          $error("output released after %0d edges", edge_count);
          errors++;
        end
        @(posedge clk);
        #1;
      end
      if (rst_sync_n !== 1'b1) begin
        $error("output not released after %0d edges", STAGES);
        errors++;
      end
      repeat ($urandom_range(0, 5)) @(posedge clk);
      @(negedge clk);
      #($urandom_range(1, 4));
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) begin
        $error("output not asserted at once");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > PULSES * 20 + 100) $fatal(1, "watchdog expired");
  end

endmodule
