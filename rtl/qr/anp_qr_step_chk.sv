module anp_qr_step_chk (
    input logic clk,
    input logic rst_n,
    input logic group_first,
    input logic p1_active_q,
    input logic p2_read_active_q,
    input logic q_valid_q,
    input logic p2_mul_active_q,
    input logic prod_valid_q,
    input logic prod_pass2_q,
    input logic prod_last_q
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int unsigned GROUP_BEATS = 32;

  // the schedule holds when groups come at most every 32 cycles
  a_group_spacing :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      group_first |=> !group_first [* GROUP_BEATS - 1]);

  a_read_port :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !(p1_active_q && p2_read_active_q));

  a_multipliers :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !(q_valid_q && p2_mul_active_q));

  a_pass_order :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      prod_valid_q && !prod_pass2_q && prod_last_q |-> ##1 !p2_mul_active_q ##1 p2_mul_active_q);

  c_step_busy :
  cover property (@(posedge clk) disable iff (!chk_rst_n) p2_read_active_q ##[1:4] p1_active_q);

endmodule
