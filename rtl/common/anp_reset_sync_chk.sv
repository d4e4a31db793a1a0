module anp_reset_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "anp_reset_sync needs STAGES >= 2");
  end

  // disable iff samples the reset as a plain condition, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // output follows an asserted input
  a_assert_follows :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n);

  // release only after the input was high for STAGES edges
  a_release_late :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, STAGES - 1));

  a_release_clean :
  assert property (@(posedge clk) disable iff (!rst_n) rst_sync_n |=> rst_sync_n);
  /* verilator lint_on SYNCASYNCNET */

endmodule
