module anp_qr_step_chk
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  bit          QAM1024    = QAM1024_DEF,
    parameter  int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int unsigned T_W        = R_W + t_extra_bits(QAM1024)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              group_first,
    input logic                              p1_active_q,
    input logic                              p2_read_active_q,
    input logic                              q_valid_q,
    input logic                              p2_mul_active_q,
    input logic                              prod_valid_q,
    input logic                              prod_pass2_q,
    input logic                              prod_last_q,
    input logic                              diag_valid_q,
    input logic    [LAYERS_MAX-1:0][T_W-1:0] t_re,
    input logic    [LAYERS_MAX-1:0][T_W-1:0] t_im,
    input cplx16_t [LAYERS_MAX-1:0]          own_r_layer
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int unsigned GROUP_BEATS = beats_per_group(LAYERS_MAX);

  // the schedule holds when groups come at most once a group of beats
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

  // r and t round the same sum, so r is within one of t at the width of r
  localparam int unsigned EXTRA_T = T_W - R_W;

  function automatic logic near_t(input logic [T_W-1:0] t, input logic [R_W-1:0] r);
    logic signed [T_W:0] t_scaled;
    logic signed [T_W:0] gap;
    t_scaled = (EXTRA_T == 0) ? $signed({t[T_W-1], t}) :
        ($signed({t[T_W-1], t}) + (T_W + 1)'(1 << EXTRA_T >> 1)) >>> EXTRA_T;
    gap = t_scaled - (T_W + 1)'($signed(r));
    return (gap >= -1) && (gap <= 1);
  endfunction

  for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_layer
    a_r_near_t :
    assert property (@(posedge clk) disable iff (!chk_rst_n) diag_valid_q |-> near_t(
        t_re[layer], own_r_layer[layer].re
    ) && near_t(
        t_im[layer], own_r_layer[layer].im
    ));
  end

  c_step_busy :
  cover property (@(posedge clk) disable iff (!chk_rst_n) p2_read_active_q ##[1:4] p1_active_q);

endmodule
