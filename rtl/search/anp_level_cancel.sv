module anp_level_cancel
  import anp_pkg::*;
#(
    parameter int LAYER = 1,
    parameter int SYMBOL_W = SYM_W,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int U_WIDTH = u_width(QAM1024, LAYERS_MAX)
) (
    input  logic                                                      clk,
    input  logic                                                      lane_cancel_valid,
    input  logic                                                      lane_cancel_first,
    input  cplx16_t     [  LAYER-1:0]                                 lane_cancel_r_off,
    input  cplxz_t                                                    lane_cancel_z,
    input  logic                                                      stage_valid_in,
    input  logic                                                      stage_first_in,
    input  logic        [        1:0][LAYERS_MAX-1:0][2*SYMBOL_W-1:0] stage_x_in,
    input  logic                                                      stage_valid_prod,
    input  logic                                                      stage_first_prod,
    input  logic                                                      stage_valid_sum,
    // only layers 4 to 7 take the tree stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                      stage_valid_tree,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [U_WIDTH-1:0]                                 cancel_pe_v0     [2],
    output logic signed [U_WIDTH-1:0]                                 cancel_pe_u_im   [2]
);

  localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX);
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

  symbol_t      [      1:0][LAYERS_MAX-1:0] x_in;
  cplx16_t      [LAYER-1:0]                 r_off_in;
  observation_t                             z_in;
  observation_t                             z_prod;
  observation_t                             z_sum;
  product_t                                 prod     [2][LAYER];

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

  // complex parts and residual
  if (LAYER < NUM_LAYERS) begin : g_sum
    logic signed [PART_W-1:0] part_re[2][LAYER];
    logic signed [PART_W-1:0] part_im[2][LAYER];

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

    // exact, then saturated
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
  end else begin : g_tree
    // the parts are negated here, so that the tree only adds
    localparam int OPERANDS = LAYER + 1;

    typedef logic [OPERANDS-1:0][SUM_W-1:0] operands_t;

    // 3:2 compressors until two rows are left, modulo 2^SUM_W like the exact sum
    function automatic logic [1:0][SUM_W-1:0] compress(input operands_t operands);
      operands_t rows;
      operands_t reduced;
      int        count;
      int        next;
      rows  = operands;
      count = OPERANDS;
      for (int round = 0; round < OPERANDS; round++) begin
        if (count > 2) begin
          reduced = '0;
          next = 0;
          for (int group = 0; group < OPERANDS / 3; group++) begin
            if (3 * group + 2 < count) begin
              logic [SUM_W-1:0] a;
              logic [SUM_W-1:0] b;
              logic [SUM_W-1:0] c;
              a = rows[3*group];
              b = rows[3*group+1];
              c = rows[3*group+2];
              reduced[next] = a ^ b ^ c;
              reduced[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
              next += 2;
            end
          end
          for (int index = 0; index < OPERANDS; index++) begin
            if (index >= 3 * (count / 3) && index < count) begin
              reduced[next] = rows[index];
              next++;
            end
          end
          rows  = reduced;
          count = next;
        end
      end
      compress = {rows[1], rows[0]};
    endfunction

    logic signed [PART_W-1:0] minus_re[2][LAYER];
    logic signed [PART_W-1:0] minus_im[2][LAYER];
    logic [1:0][SUM_W-1:0] tree_re[2];
    logic [1:0][SUM_W-1:0] tree_im[2];

    always_ff @(posedge clk) begin
      if (stage_valid_prod) begin
        for (int side = 0; side < 2; side++) begin
          for (int column = 0; column < LAYER; column++) begin
            minus_re[side][column] <= PART_W'(prod[side][column].im_im)
                - PART_W'(prod[side][column].re_re);
            minus_im[side][column] <= -PART_W'(prod[side][column].re_im)
                - PART_W'(prod[side][column].im_re);
          end
        end
      end
    end

    // carry-save tree
    always_ff @(posedge clk) begin
      if (stage_valid_sum) begin
        for (int side = 0; side < 2; side++) begin
          operands_t operands_re;
          operands_t operands_im;
          operands_re[0] = SUM_W'(z_sum.re);
          operands_im[0] = SUM_W'(z_sum.im);
          for (int column = 0; column < LAYER; column++) begin
            operands_re[column+1] = SUM_W'(minus_re[side][column]);
            operands_im[column+1] = SUM_W'(minus_im[side][column]);
          end
          tree_re[side] <= compress(operands_re);
          tree_im[side] <= compress(operands_im);
        end
      end
    end

    // final add, then saturated
    always_ff @(posedge clk) begin
      if (stage_valid_tree) begin
        for (int side = 0; side < 2; side++) begin
          cancel_pe_v0[side]   <= saturate(tree_re[side][0] + tree_re[side][1]);
          cancel_pe_u_im[side] <= saturate(tree_im[side][0] + tree_im[side][1]);
        end
      end
    end
  end

endmodule
