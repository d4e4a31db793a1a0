module anp_level_cancel
  import anp_pkg::*;
#(
    parameter int LAYER = 1,
    parameter int SYMBOL_W = SYM_W,
    parameter bit QAM1024 = QAM1024_DEF,
    localparam int U_WIDTH = u_width(QAM1024)
) (
    input  logic                                                      clk,
    input  logic                                                      lane_cancel_valid,
    input  logic                                                      lane_cancel_first,
    input  cplx16_t     [  LAYER-1:0]                                 lane_cancel_r_off,
    input  cplxz_t                                                    lane_cancel_z,
    input  logic                                                      stage_valid_in,
    input  logic                                                      stage_first_in,
    input  logic        [        1:0][NUM_LAYERS-1:0][2*SYMBOL_W-1:0] stage_x_in,
    input  logic                                                      stage_valid_prod,
    input  logic                                                      stage_first_prod,
    input  logic                                                      stage_valid_sum,
    output logic signed [U_WIDTH-1:0]                                 cancel_pe_v0     [2],
    output logic signed [U_WIDTH-1:0]                                 cancel_pe_u_im   [2]
);

  localparam int Z_WIDTH = z_width(QAM1024);
  localparam int PRODUCT_W = SAMPLE_W + SYMBOL_W;
  localparam int PART_W = PRODUCT_W + 1;
  localparam int SUM_W = Z_WIDTH + 4;

  typedef struct packed {
    logic signed [SYMBOL_W-1:0] im;
    logic signed [SYMBOL_W-1:0] re;
  } symbol_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] re_im;
    logic signed [PRODUCT_W-1:0] im_re;
  } product_t;

  typedef struct packed {
    logic signed [Z_WIDTH-1:0] im;
    logic signed [Z_WIDTH-1:0] re;
  } observation_t;

  function automatic logic signed [U_WIDTH-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (U_WIDTH - 1) - 1)) begin
      saturate = {1'b0, {(U_WIDTH - 1) {1'b1}}};
    end else if (value < -SUM_W'(2 ** (U_WIDTH - 1))) begin
      saturate = {1'b1, {(U_WIDTH - 1) {1'b0}}};
    end else begin
      saturate = value[U_WIDTH-1:0];
    end
  endfunction

  symbol_t      [       1:0][NUM_LAYERS-1:0] x_in;
  cplx16_t      [ LAYER-1:0]                 r_off_in;
  observation_t                              z_in;
  observation_t                              z_prod;
  observation_t                              z_sum;
  product_t                                  prod     [2][LAYER];
  logic signed  [PART_W-1:0]                 part_re  [2][LAYER];
  logic signed  [PART_W-1:0]                 part_im  [2][LAYER];

  assign x_in = stage_x_in;

  // context of the vector at each stage
  always_ff @(posedge clk) begin
    if (lane_cancel_valid && lane_cancel_first) begin
      r_off_in <= lane_cancel_r_off;
      z_in     <= '{im: lane_cancel_z.im[Z_WIDTH-1:0], re: lane_cancel_z.re[Z_WIDTH-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_in && stage_first_in) begin
      z_prod <= z_in;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_prod && stage_first_prod) begin
      z_sum <= z_prod;
    end
  end

  // products R(j,j') * x[j']
  always_ff @(posedge clk) begin
    if (stage_valid_in) begin
      for (int side = 0; side < 2; side++) begin
        for (int column = 0; column < LAYER; column++) begin
          prod[side][column].re_re <= r_off_in[column].re * x_in[side][column].re;
          prod[side][column].im_im <= r_off_in[column].im * x_in[side][column].im;
          prod[side][column].re_im <= r_off_in[column].re * x_in[side][column].im;
          prod[side][column].im_re <= r_off_in[column].im * x_in[side][column].re;
        end
      end
    end
  end

  // complex parts
  always_ff @(posedge clk) begin
    if (stage_valid_prod) begin
      for (int side = 0; side < 2; side++) begin
        for (int column = 0; column < LAYER; column++) begin
          part_re[side][column] <= PART_W'(prod[side][column].re_re)
              - PART_W'(prod[side][column].im_im);
          part_im[side][column] <= PART_W'(prod[side][column].re_im)
              + PART_W'(prod[side][column].im_re);
        end
      end
    end
  end

  // residual, exact then saturated
  always_ff @(posedge clk) begin
    if (stage_valid_sum) begin
      for (int side = 0; side < 2; side++) begin
        logic signed [SUM_W-1:0] sum_re;
        logic signed [SUM_W-1:0] sum_im;
        sum_re = SUM_W'(z_sum.re);
        sum_im = SUM_W'(z_sum.im);
        for (int column = 0; column < LAYER; column++) begin
          sum_re -= SUM_W'(part_re[side][column]);
          sum_im -= SUM_W'(part_im[side][column]);
        end
        cancel_pe_v0[side]   <= saturate(sum_re);
        cancel_pe_u_im[side] <= saturate(sum_im);
      end
    end
  end

endmodule
