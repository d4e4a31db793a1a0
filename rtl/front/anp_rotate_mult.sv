module anp_rotate_mult
  import anp_pkg::*;
#(
    parameter  bit QAM1024    = QAM1024_DEF,
    parameter  int LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int ROWS       = LAYERS_MAX / 2,
    localparam int Z_WIDTH    = z_width(QAM1024, LAYERS_MAX)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   rot_mult_valid,
    input  logic                                                   rot_mult_phase,
    input  cplx16_t     [      ROWS-1:0][NUM_ANT-1:0]              rot_mult_qh,
    input  cplx16_t     [   NUM_ANT-1:0]                           rot_mult_y,
    input  logic signed [     EXP_W-1:0]                           rot_mult_exponent,
    output logic                                                   mult_rot_valid,
    output logic        [LAYERS_MAX-1:0][        1:0][Z_WIDTH-1:0] mult_rot_z
);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_build_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int PAIR_W = PROD_W + 1;
  localparam int SUM2_W = PAIR_W + 1;
  localparam int SUM4_W = PAIR_W + 2;
  localparam int SUM8_W = PAIR_W + 3;
  localparam int ROUND_W = SUM8_W + 1;
  localparam int SHIFT_W = 5;
  localparam int MIN_SHIFT = 1;
  localparam int MAX_SHIFT = 18;
  localparam int STAGES = 6;
  localparam logic signed [ROUND_W-1:0] Z_MAX = ROUND_W'((1 << (Z_WIDTH - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] Z_MIN = -ROUND_W'(1 << (Z_WIDTH - 1));

  typedef struct packed {
    logic signed [PROD_W-1:0] re_re;
    logic signed [PROD_W-1:0] im_im;
    logic signed [PROD_W-1:0] re_im;
    logic signed [PROD_W-1:0] im_re;
  } prod_t;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] phase_q;
  logic [SHIFT_W-1:0] shift_q[STAGES];
  logic [SHIFT_W-1:0] shift_in;

  prod_t [ROWS-1:0][NUM_ANT-1:0] product_s1;
  logic signed [PAIR_W-1:0] pair_s2[ROWS][NUM_ANT][2];
  logic signed [SUM2_W-1:0] sum_s3[ROWS][NUM_ANT/2][2];
  logic signed [SUM4_W-1:0] sum_s4[ROWS][NUM_ANT/4][2];
  logic signed [SUM8_W-1:0] sum_s5[ROWS][2];
  logic signed [ROUND_W-1:0] round_s6[ROWS][2];
  logic signed [Z_WIDTH-1:0] z_s6[ROWS][2];
  logic [ROWS-1:0][1:0][Z_WIDTH-1:0] z_low_q;

  // shift 14 - g, held to the range of legal exponents
  always_comb begin
    int shift;
    shift = 14 - int'(rot_mult_exponent);
    if (shift < MIN_SHIFT) begin
      shift = MIN_SHIFT;
    end else if (shift > MAX_SHIFT) begin
      shift = MAX_SHIFT;
    end
    shift_in = SHIFT_W'(shift);
  end

  // stage flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      phase_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], rot_mult_valid};
      phase_q <= {phase_q[STAGES-2:0], rot_mult_phase};
    end
  end

  always_ff @(posedge clk) begin
    if (rot_mult_valid) begin
      shift_q[0] <= shift_in;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        shift_q[stage] <= shift_q[stage-1];
      end
    end
  end

  // products of conj(q) and y
  always_ff @(posedge clk) begin
    if (rot_mult_valid) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          product_s1[row][ant].re_re <= rot_mult_qh[row][ant].re * rot_mult_y[ant].re;
          product_s1[row][ant].im_im <= rot_mult_qh[row][ant].im * rot_mult_y[ant].im;
          product_s1[row][ant].re_im <= rot_mult_qh[row][ant].re * rot_mult_y[ant].im;
          product_s1[row][ant].im_re <= rot_mult_qh[row][ant].im * rot_mult_y[ant].re;
        end
      end
    end
  end

  // real and imaginary parts per antenna
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int ant = 0; ant < NUM_ANT; ant++) begin
          pair_s2[row][ant][0] <= PAIR_W'(product_s1[row][ant].re_re) + PAIR_W'(product_s1[row][ant].im_im);
          pair_s2[row][ant][1] <= PAIR_W'(product_s1[row][ant].re_im) - PAIR_W'(product_s1[row][ant].im_re);
        end
      end
    end
  end

  // antenna sums
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int index = 0; index < NUM_ANT / 2; index++) begin
          for (int part = 0; part < 2; part++) begin
            sum_s3[row][index][part] <= SUM2_W'(pair_s2[row][2*index][part]) +
                SUM2_W'(pair_s2[row][2*index+1][part]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int index = 0; index < NUM_ANT / 4; index++) begin
          for (int part = 0; part < 2; part++) begin
            sum_s4[row][index][part] <= SUM4_W'(sum_s3[row][2*index][part]) +
                SUM4_W'(sum_s3[row][2*index+1][part]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          sum_s5[row][part] <= SUM8_W'(sum_s4[row][0][part]) + SUM8_W'(sum_s4[row][1][part]);
        end
      end
    end
  end

  // rounding constant
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int part = 0; part < 2; part++) begin
          round_s6[row][part] <= ROUND_W'(sum_s5[row][part]) + (ROUND_W'(1) << (shift_q[4] - SHIFT_W'(1)));
        end
      end
    end
  end

  // shift and saturate
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ROUND_W-1:0] shifted;
        shifted = round_s6[row][part] >>> shift_q[5];
        if (shifted > Z_MAX) begin
          z_s6[row][part] = {1'b0, {(Z_WIDTH - 1) {1'b1}}};
        end else if (shifted < Z_MIN) begin
          z_s6[row][part] = {1'b1, {(Z_WIDTH - 1) {1'b0}}};
        end else begin
          z_s6[row][part] = Z_WIDTH'(shifted);
        end
      end
    end
  end

  // the first phase waits for the second
  always_ff @(posedge clk) begin
    if (valid_q[5] && !phase_q[5]) begin
      for (int row = 0; row < ROWS; row++) begin
        z_low_q[row][0] <= z_s6[row][0];
        z_low_q[row][1] <= z_s6[row][1];
      end
    end
  end

  assign mult_rot_valid = valid_q[5] && phase_q[5];

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      mult_rot_z[row] = z_low_q[row];
      mult_rot_z[ROWS+row][0] = z_s6[row][0];
      mult_rot_z[ROWS+row][1] = z_s6[row][1];
    end
  end

endmodule
