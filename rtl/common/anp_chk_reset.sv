module anp_chk_reset (
    input  logic clk,
    input  logic rst_n,
    output logic chk_rst_n
);

  logic edge_seen_q;
  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_seen_q <= 1'b0;
    end else begin
      edge_seen_q <= 1'b1;
    end
  end

  // release on the falling edge, so that the first rising edge after a reset reads low both in
  // the simulator, which evaluates disable iff after that edge's updates, and in Verilator,
  // which evaluates it at the edge
  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= edge_seen_q;
    end
  end

  assign chk_rst_n = rst_n && release_q;

endmodule
