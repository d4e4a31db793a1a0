module anp_reset_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "anp_reset_sync needs STAGES >= 2");
  end

  // output follows an asserted input
  a_assert_follows :
  assert property (@(posedge clk) !chk_rst_n |-> !rst_sync_n);

  // release only after the input was high for STAGES edges
  a_release_late :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(chk_rst_n, STAGES - 1));

  a_release_clean :
  assert property (@(posedge clk) disable iff (!chk_rst_n) rst_sync_n |=> rst_sync_n);

endmodule
