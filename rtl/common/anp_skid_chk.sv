module anp_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  // upstream holds an offer until it is taken
  a_in_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  // output held under backpressure
  a_out_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // the skid entry is used only under backpressure
  a_ready_drop :
  assert property (@(posedge clk) disable iff (!chk_rst_n) $fell(
      in_ready
  ) |-> $past(
      out_valid && !out_ready
  ));

  a_ready_free :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !out_valid |-> in_ready);

  a_reset_idle :
  assert property (@(posedge clk) !chk_rst_n |-> !out_valid && in_ready);

  c_skid_used :
  cover property (@(posedge clk) disable iff (!chk_rst_n) !in_ready ##1 in_ready);

endmodule
