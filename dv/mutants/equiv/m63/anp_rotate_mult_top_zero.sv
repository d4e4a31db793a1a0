module anp_rotate_mult_top_zero
  import anp_pkg::*;
#(
    parameter bit QAM1024 = 1'b0,
    parameter int LAYERS_MAX = 4,
    localparam int ROWS = LAYERS_MAX / 2,
    localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      rot_mult_valid,
    input logic                                      rot_mult_phase,
    input cplx16_t     [ROWS-1:0][NUM_ANT-1:0]       rot_mult_qh,
    input cplx16_t     [NUM_ANT-1:0]                 rot_mult_y,
    input logic signed [EXP_W-1:0]                   rot_mult_exponent
);

  // reset in the first cycle, free after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started || !rst_n);
  end

  logic mult_rot_valid;
  logic [LAYERS_MAX-1:0][1:0][Z_WIDTH-1:0] mult_rot_z;

  anp_rotate_mult #(
      .QAM1024   (QAM1024),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_mult (
      .clk              (clk),
      .rst_n            (rst_n),
      .rot_mult_valid   (rot_mult_valid),
      .rot_mult_phase   (rot_mult_phase),
      .rot_mult_qh      (rot_mult_qh),
      .rot_mult_y       (rot_mult_y),
      .rot_mult_exponent(rot_mult_exponent),
      .mult_rot_valid   (mult_rot_valid),
      .mult_rot_z       (mult_rot_z)
  );

  // second phases, six cycles back
  logic [5:0] second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= '0;
    end else begin
      second_q <= {second_q[4:0], rot_mult_valid && rot_mult_phase};
    end
  end

  for (genvar stage = 0; stage < 6; stage++) begin : g_stage
    a_second_stage :
    assert property (@(posedge clk) !rst_n
        || second_q[stage] == (u_mult.valid_q[stage] && u_mult.phase_q[stage]));
  end

  // the rotation unit takes this and the zero last row below as given when its multiplier is cut
  a_result_timing :
  assert property (@(posedge clk) !rst_n || mult_rot_valid == second_q[5]);

endmodule

// last row of each stage of a second phase whose last row of Q was zero
module anp_rotate_mult_zero_rows #(
    parameter int NUM_ANT = 8,
    parameter int PROD_W = 1,
    parameter int PAIR_W = 1,
    parameter int ROUND_W = 1,
    parameter int SHIFT_W = 1,
    parameter int MIN_SHIFT = 1,
    parameter int MAX_SHIFT = 1,
    parameter int Z_ROW_W = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rot_mult_valid,
    input logic                            rot_mult_phase,
    input logic                            qh_last_zero,
    input logic        [              5:0] valid_q,
    input logic        [              5:0] phase_q,
    input logic        [      SHIFT_W-1:0] shift        [6],
    input logic        [4*NUM_ANT*PROD_W-1:0] product,
    input logic signed [       PAIR_W-1:0] pair         [NUM_ANT][2],
    input logic signed [         PAIR_W:0] sum2         [NUM_ANT/2][2],
    input logic signed [     PAIR_W+1:0] sum4         [NUM_ANT/4][2],
    input logic signed [     PAIR_W+2:0] sum8         [2],
    input logic signed [      ROUND_W-1:0] round        [2],
    input logic        [      Z_ROW_W-1:0] z_last
);

  logic [5:0] zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= '0;
    end else begin
      zero_q <= {zero_q[4:0], rot_mult_valid && rot_mult_phase && qh_last_zero};
    end
  end

  for (genvar stage = 0; stage < 6; stage++) begin : g_stage
    a_zero_valid :
    assert property (@(posedge clk) !rst_n || !zero_q[stage] || (valid_q[stage] && phase_q[stage]));

    a_shift_range :
    assert property (@(posedge clk) !rst_n || !valid_q[stage]
        || (shift[stage] >= SHIFT_W'(MIN_SHIFT) && shift[stage] <= SHIFT_W'(MAX_SHIFT)));
  end

  a_product_zero :
  assert property (@(posedge clk) !rst_n || !zero_q[0] || product == '0);

  for (genvar part = 0; part < 2; part++) begin : g_part
    for (genvar ant = 0; ant < NUM_ANT; ant++) begin : g_pair
      a_pair_zero :
      assert property (@(posedge clk) !rst_n || !zero_q[1] || pair[ant][part] == '0);
    end

    for (genvar index = 0; index < NUM_ANT / 2; index++) begin : g_sum2
      a_sum2_zero :
      assert property (@(posedge clk) !rst_n || !zero_q[2] || sum2[index][part] == '0);
    end

    for (genvar index = 0; index < NUM_ANT / 4; index++) begin : g_sum4
      a_sum4_zero :
      assert property (@(posedge clk) !rst_n || !zero_q[3] || sum4[index][part] == '0);
    end

    a_sum8_zero :
    assert property (@(posedge clk) !rst_n || !zero_q[4] || sum8[part] == '0);

    // only the rounding constant is left
    a_round_half :
    assert property (@(posedge clk) !rst_n || !zero_q[5]
        || round[part] == (ROUND_W'(1) << (shift[5] - SHIFT_W'(1))));
  end

  a_last_row_zero :
  assert property (@(posedge clk) !rst_n || !zero_q[5] || z_last == '0);

endmodule

bind anp_rotate_mult anp_rotate_mult_zero_rows #(
    .NUM_ANT  (NUM_ANT),
    .PROD_W   (PROD_W),
    .PAIR_W   (PAIR_W),
    .ROUND_W  (ROUND_W),
    .SHIFT_W  (SHIFT_W),
    .MIN_SHIFT(MIN_SHIFT),
    .MAX_SHIFT(MAX_SHIFT),
    .Z_ROW_W  (2 * Z_WIDTH)
) u_zero_rows (
    .clk           (clk),
    .rst_n         (rst_n),
    .rot_mult_valid(rot_mult_valid),
    .rot_mult_phase(rot_mult_phase),
    .qh_last_zero  (rot_mult_qh[ROWS-1] == '0),
    .valid_q       (valid_q),
    .phase_q       (phase_q),
    .shift         (shift_q),
    .product       (product_s1[ROWS-1]),
    .pair          (pair_s2[ROWS-1]),
    .sum2          (sum_s3[ROWS-1]),
    .sum4          (sum_s4[ROWS-1]),
    .sum8          (sum_s5[ROWS-1]),
    .round         (round_s6[ROWS-1]),
    .z_last        (mult_rot_z[LAYERS_MAX-1])
);
