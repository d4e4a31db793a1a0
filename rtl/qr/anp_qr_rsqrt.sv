module anp_qr_rsqrt
  import anp_qr_pkg::*;
#(
    parameter int unsigned X_W = 39
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic        [X_W-1:0] in_x,
    output logic                  out_valid,
    output logic        [Y_W-1:0] out_y,
    output logic signed [S_W-1:0] out_s
);

  localparam int unsigned M_W = 34;
  localparam int unsigned XM_W = (X_W > M_W) ? X_W : M_W;
  localparam int unsigned MM_W = M_W - 17;
  localparam int unsigned T_W = 2 * Y_W - 16;
  localparam int unsigned W_W = MM_W + T_W - 15;
  localparam int unsigned D_W = 18;
  localparam int unsigned NEWTON = 2;
  localparam logic [D_W-1:0] THREE = D_W'(3 * 65536);

  // normalize
  logic                  norm_valid_q;
  logic        [X_W-1:0] norm_x_q;
  logic signed [S_W-1:0] norm_s_q;
  logic        [    6:0] x_bitlen;

  always_comb begin
    x_bitlen = '0;
    for (int bit_index = 0; bit_index < X_W; bit_index++) begin
      if (in_x[bit_index]) begin
        x_bitlen = 7'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      norm_x_q <= in_x;
      norm_s_q <= S_W'((8'sd34 - $signed({1'b0, x_bitlen})) >>> 1);
    end
  end

  // seed
  logic [XM_W-1:0] x_wide;
  // m fits 34 bits and only its top 23 bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [XM_W-1:0] m_wide;
  logic [M_W-1:0] m;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] shift_left;
  logic [5:0] shift_right;
  logic [15:0] seed;
  logic seed_valid_q;
  logic [Y_W-1:0] seed_y_q;
  logic [MM_W-1:0] seed_mm_q;
  logic signed [S_W-1:0] seed_s_q;

  assign x_wide = XM_W'(norm_x_q);
  assign shift_left = norm_s_q[S_W-1] ? 6'd0 : 6'(norm_s_q <<< 1);
  assign shift_right = norm_s_q[S_W-1] ? 6'(-(norm_s_q <<< 1)) : 6'd0;
  assign m_wide = (x_wide << shift_left) >> shift_right;
  assign m = m_wide[M_W-1:0];

  anp_qr_seed u_seed (
      .index(m[M_W-1-:6]),
      .seed (seed)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q <= 1'b0;
    end else begin
      seed_valid_q <= norm_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_q) begin
      seed_y_q  <= Y_W'(seed);
      seed_mm_q <= m[M_W-1:17];
      seed_s_q  <= norm_s_q;
    end
  end

  // newton steps, four stages each
  logic [NEWTON:0] iter_valid;
  logic [Y_W-1:0] iter_y[NEWTON+1];
  logic [MM_W-1:0] iter_mm[NEWTON+1];
  logic signed [S_W-1:0] iter_s[NEWTON+1];

  assign iter_valid[0] = seed_valid_q;
  assign iter_y[0] = seed_y_q;
  assign iter_mm[0] = seed_mm_q;
  assign iter_s[0] = seed_s_q;

  for (genvar iter = 0; iter < NEWTON; iter++) begin : g_newton
    logic [3:0] valid_q;
    logic [Y_W-1:0] y_q[3];
    logic [MM_W-1:0] mm_q[3];
    logic signed [S_W-1:0] s_q[4];
    logic [T_W-1:0] t_q;
    logic [W_W-1:0] w_q;
    logic [D_W-1:0] d_q;
    logic [Y_W-1:0] next_y_q;
    // low bits are dropped by the shifts
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*Y_W-1:0] y_square;
    logic [MM_W+T_W-1:0] mm_t;
    logic [Y_W+D_W-1:0] y_d;
    /* verilator lint_on UNUSEDSIGNAL */

    assign y_square = iter_y[iter] * iter_y[iter];
    assign mm_t = mm_q[0] * t_q;
    assign y_d = y_q[2] * d_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[2:0], iter_valid[iter]};
      end
    end

    // t = y^2 >> 16
    always_ff @(posedge clk) begin
      if (iter_valid[iter]) begin
        t_q     <= y_square[2*Y_W-1:16];
        y_q[0]  <= iter_y[iter];
        mm_q[0] <= iter_mm[iter];
        s_q[0]  <= iter_s[iter];
      end
    end

    // w = mm * t >> 15
    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        w_q     <= mm_t[MM_W+T_W-1:15];
        y_q[1]  <= y_q[0];
        mm_q[1] <= mm_q[0];
        s_q[1]  <= s_q[0];
      end
    end

    // d = max(0, 3 * 2^16 - w)
    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        d_q     <= (W_W'(THREE) > w_q) ? THREE - D_W'(w_q) : '0;
        y_q[2]  <= y_q[1];
        mm_q[2] <= mm_q[1];
        s_q[2]  <= s_q[1];
      end
    end

    // y = y * d >> 17, below 2^17 from a seed within 2 percent
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        next_y_q <= y_d[17+:Y_W];
        s_q[3]   <= s_q[2];
      end
    end

    assign iter_valid[iter+1] = valid_q[3];
    assign iter_y[iter+1] = next_y_q;
    assign iter_mm[iter+1] = mm_q[2];
    assign iter_s[iter+1] = s_q[3];
  end

  assign out_valid = iter_valid[NEWTON];
  assign out_y = iter_y[NEWTON];
  assign out_s = iter_s[NEWTON];

endmodule
