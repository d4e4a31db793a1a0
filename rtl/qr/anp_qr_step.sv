module anp_qr_step
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  bit          QAM1024    = QAM1024_DEF,
    parameter  int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    parameter  int unsigned STEP       = 0,
    localparam int unsigned CTX_W      = step_ctx_width(QAM1024, LAYERS_MAX),
    localparam int unsigned RES_W      = step_res_width(LAYERS_MAX)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               prev_step_valid,
    input  logic   [     ROW_W-1:0]            prev_step_row,
    input  cplxa_t [LAYERS_MAX-1:0]            prev_step_data,
    input  logic   [     CTX_W-1:0]            prev_step_ctx,
    // results of this and later steps arrive as zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [LAYERS_MAX-1:0][RES_W-1:0] prev_step_res,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               step_next_valid,
    output logic   [     ROW_W-1:0]            step_next_row,
    output cplxa_t [LAYERS_MAX-1:0]            step_next_data,
    output logic   [     CTX_W-1:0]            step_next_ctx,
    output logic   [LAYERS_MAX-1:0][RES_W-1:0] step_next_res
);

  localparam int unsigned NUM_ROWS = qr_rows(LAYERS_MAX);
  localparam int unsigned PERM_BITS = perm_width(LAYERS_MAX);
  localparam int unsigned PAIRS = LAYERS_MAX / 2;
  localparam int unsigned LAST_ROW = NUM_ROWS - 1;
  localparam int unsigned SQUARE_W = 2 * A_W - 1;
  localparam int unsigned RAM_W = LAYERS_MAX * $bits(cplxa_t);
  localparam int unsigned ANT_RAM_DEPTH = 2 * NUM_ANT;
  localparam int unsigned ANT_ADDR_W = $clog2(ANT_RAM_DEPTH);
  localparam int unsigned NOISE_RAM_DEPTH = 2 * LAYERS_MAX;
  localparam int unsigned NOISE_ADDR_W = $clog2(NOISE_RAM_DEPTH);
  localparam int unsigned QPROD_W = A_W + Y_W + 1;
  localparam int unsigned PROD_W = QH_W + A_W;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned EXTRA_T = t_extra_bits(QAM1024);
  localparam int unsigned T_W = R_W + EXTRA_T;
  localparam int unsigned T_SHIFT = 16 - EXTRA_T;
  localparam int unsigned PROJ_SHIFT = 12 + EXTRA_T;
  localparam int unsigned NU_SHIFT = 4 - 2 * EXTRA_T;
  localparam int unsigned R_SQUARE_W = 2 * T_W;
  localparam int unsigned DIAG_SQUARE_W = 2 * (R_W - 1);
  localparam logic signed [ACC_W-1:0] R_HALF = ACC_W'(1) <<< (T_SHIFT - 1);
  // the stored r and the diagonal round at 2^16 from the same sums as t
  localparam logic signed [ACC_W-1:0] R_OFFSET = ACC_W'(1 << 15) - R_HALF;
  localparam logic signed [ACC_W-1:0] PROJ_HALF = ACC_W'(1) <<< (PROJ_SHIFT - 1);

  if (!layers_max_valid(LAYERS_MAX)) begin : g_layers_max_check
    $error("anp_qr_step: LAYERS_MAX must be 4 or 8");
  end

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef cplxa_t [LAYERS_MAX-1:0] row_t;

  typedef struct packed {
    mtag_t tag;
    logic [layer_count_width(LAYERS_MAX)-1:0] layers;
    logic signed [EXP_W-1:0] exponent;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [LAYERS_MAX-1:0] remaining;
    logic [LAYERS_MAX-1:0][NORM_W-1:0] nu;
    logic [LAYERS_MAX-1:0][BIAS_W-1:0] bias;
  } step_ctx_t;

  typedef struct packed {
    cplx16_t [NUM_ANT-1:0] q;
    logic [R_W-1:0] r_diag;
    cplx16_t [LAYERS_MAX-1:0] r_layer;
    logic [PERM_BITS-1:0] perm;
    logic [BETA_W-1:0] beta;
    logic [RHO_W-1:0] rho;
  } qr_res_t;

  function automatic logic signed [QH_W-1:0] sat_q(input acc_t value);
    if (value > acc_t'((1 <<< (QH_W - 1)) - 1)) begin
      return {1'b0, {(QH_W - 1) {1'b1}}};
    end else if (value < -acc_t'(1 <<< (QH_W - 1))) begin
      return {1'b1, {(QH_W - 1) {1'b0}}};
    end
    return value[QH_W-1:0];
  endfunction

  function automatic logic signed [QH_W:0] sat_q_negated(input acc_t value);
    if (value > acc_t'(1 <<< (QH_W - 1))) begin
      return (QH_W + 1)'(1 <<< (QH_W - 1));
    end else if (value < -acc_t'((1 <<< (QH_W - 1)) - 1)) begin
      return -(QH_W + 1)'((1 <<< (QH_W - 1)) - 1);
    end
    return value[QH_W:0];
  endfunction

  function automatic logic signed [T_W-1:0] sat_t(input acc_t value);
    if (value > acc_t'((1 <<< (T_W - 1)) - 1)) begin
      return {1'b0, {(T_W - 1) {1'b1}}};
    end else if (value < -acc_t'(1 <<< (T_W - 1))) begin
      return {1'b1, {(T_W - 1) {1'b0}}};
    end
    return value[T_W-1:0];
  endfunction

  function automatic logic signed [A_W-1:0] sat_a(input acc_t value);
    if (value > acc_t'((1 <<< (A_W - 1)) - 1)) begin
      return {1'b0, {(A_W - 1) {1'b1}}};
    end else if (value < -acc_t'(1 <<< (A_W - 1))) begin
      return {1'b1, {(A_W - 1) {1'b0}}};
    end
    return value[A_W-1:0];
  endfunction

  // rows in, two banks by group parity
  // antenna and noise rows are kept in separate rams of 2^n words, so that no row
  // number can address past the end of a ram
  logic wr_bank_q;
  logic write_noise;
  logic ant_write_en;
  logic [ANT_ADDR_W-1:0] ant_write_addr;
  logic noise_write_en;
  logic [NOISE_ADDR_W-1:0] noise_write_addr;
  logic ram_read_en;
  logic read_noise;
  logic read_noise_q;
  logic ant_read_en;
  logic [ANT_ADDR_W-1:0] ant_read_addr;
  logic noise_read_en;
  logic [NOISE_ADDR_W-1:0] noise_read_addr;
  row_t ant_read_data;
  row_t noise_read_data;
  row_t ram_read_data;
  logic rd_bank_q;
  logic [ROW_W-1:0] rd_row;
  logic [NOISE_ADDR_W-2:0] rd_noise_row;
  logic [NOISE_ADDR_W-2:0] wr_noise_row;

  assign write_noise = (prev_step_row >= ROW_W'(NUM_ANT));
  assign wr_noise_row = (NOISE_ADDR_W - 1)'(prev_step_row - ROW_W'(NUM_ANT));
  assign ant_write_en = prev_step_valid && !write_noise;
  assign noise_write_en = prev_step_valid && write_noise;
  assign ant_write_addr = {wr_bank_q, prev_step_row[ANT_ADDR_W-2:0]};
  assign noise_write_addr = {wr_bank_q, wr_noise_row};

  assign read_noise = (rd_row >= ROW_W'(NUM_ANT));
  assign rd_noise_row = (NOISE_ADDR_W - 1)'(rd_row - ROW_W'(NUM_ANT));
  assign ant_read_en = ram_read_en && !read_noise;
  assign noise_read_en = ram_read_en && read_noise;
  assign ant_read_addr = {rd_bank_q, rd_row[ANT_ADDR_W-2:0]};
  assign noise_read_addr = {rd_bank_q, rd_noise_row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q <= 1'b0;
    end else if (prev_step_valid && (prev_step_row == ROW_W'(LAST_ROW))) begin
      wr_bank_q <= !wr_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read_en) begin
      read_noise_q <= read_noise;
    end
  end

  anp_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(ANT_RAM_DEPTH)
  ) u_ant_ram (
      .clk       (clk),
      .write_en  (ant_write_en),
      .write_addr(ant_write_addr),
      .write_data(prev_step_data),
      .read_en   (ant_read_en),
      .read_addr (ant_read_addr),
      .read_data (ant_read_data)
  );

  anp_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(NOISE_RAM_DEPTH)
  ) u_noise_ram (
      .clk       (clk),
      .write_en  (noise_write_en),
      .write_addr(noise_write_addr),
      .write_data(prev_step_data),
      .read_en   (noise_read_en),
      .read_addr (noise_read_addr),
      .read_data (noise_read_data)
  );

  assign ram_read_data = read_noise_q ? noise_read_data : ant_read_data;

  // group state in
  logic group_first;
  // the first step takes nu and the bias from its own rows
  /* verilator lint_off UNUSEDSIGNAL */
  step_ctx_t ctx_in_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign group_first = prev_step_valid && (prev_step_row == '0);

  always_ff @(posedge clk) begin
    if (group_first) begin
      ctx_in_q <= prev_step_ctx[$bits(step_ctx_t)-1:0];
    end
  end

  // exact column norms of the rows in
  logic square_valid_q;
  logic [ROW_W-1:0] square_row_q;
  logic [LAYERS_MAX-1:0][SQUARE_W-1:0] square_re_q;
  logic [LAYERS_MAX-1:0][SQUARE_W-1:0] square_im_q;
  logic [LAYERS_MAX-1:0][NORM_W-1:0] norm_q;
  logic norm_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      norm_done_q    <= 1'b0;
    end else begin
      square_valid_q <= prev_step_valid;
      norm_done_q    <= square_valid_q && (square_row_q == ROW_W'(LAST_ROW));
    end
  end

  always_ff @(posedge clk) begin
    if (prev_step_valid) begin
      square_row_q <= prev_step_row;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        square_re_q[layer] <= SQUARE_W'(prev_step_data[layer].re * prev_step_data[layer].re);
        square_im_q[layer] <= SQUARE_W'(prev_step_data[layer].im * prev_step_data[layer].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        norm_q[layer] <= ((square_row_q == '0) ? '0 : norm_q[layer])
            + NORM_W'(square_re_q[layer]) + NORM_W'(square_im_q[layer]);
      end
    end
  end

  // norms and bias terms of the first step come from the rows in
  logic [LAYERS_MAX-1:0][NORM_W-1:0] nu_in;
  logic [LAYERS_MAX-1:0][BIAS_W-1:0] bias_in;

  if (STEP == 0) begin : g_first
    logic [LAYERS_MAX-1:0][BIAS_W-1:0] bias_q;

    for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_bias
      always_ff @(posedge clk) begin
        if (square_valid_q && (square_row_q == ROW_W'(NUM_ANT + layer))) begin
          bias_q[layer] <= BIAS_W'(square_re_q[layer] >> 4);
        end
      end
    end

    assign nu_in   = norm_q;
    assign bias_in = bias_q;
  end else begin : g_later
    assign nu_in   = ctx_in_q.nu;
    assign bias_in = ctx_in_q.bias;
  end

  // pivot, least nu among the remaining layers, lower layer on a tie
  logic pair_valid_q;
  logic [PAIRS-1:0] pair_any_q;
  logic [PAIRS-1:0] pair_pick_q;
  logic [PAIRS-1:0][NORM_W-1:0] pair_nu_q;
  logic pivot_valid_q;
  logic pivot_active_q;
  logic [PERM_BITS-1:0] pivot_q;
  logic choice_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q  <= 1'b0;
      pivot_valid_q <= 1'b0;
    end else begin
      pair_valid_q  <= norm_done_q;
      pivot_valid_q <= choice_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_done_q) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        logic take_upper;
        take_upper = ctx_in_q.remaining[2*pair+1]
            && (!ctx_in_q.remaining[2*pair] || (nu_in[2*pair+1] < nu_in[2*pair]));
        pair_any_q[pair]  <= ctx_in_q.remaining[2*pair] || ctx_in_q.remaining[2*pair+1];
        pair_pick_q[pair] <= take_upper;
        pair_nu_q[pair]   <= take_upper ? nu_in[2*pair+1] : nu_in[2*pair];
      end
    end
  end

  // the 8-layer build takes one more stage for the pairs of pairs
  if (LAYERS_MAX > NUM_LAYERS) begin : g_pivot_tree
    logic half_valid_q;
    logic [1:0] half_any_q;
    logic [1:0][1:0] half_index_q;
    logic [1:0][NORM_W-1:0] half_nu_q;
    logic pivot_upper;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_valid_q <= 1'b0;
      end else begin
        half_valid_q <= pair_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (pair_valid_q) begin
        for (int half = 0; half < 2; half++) begin
          logic take_upper;
          take_upper = pair_any_q[2*half+1]
              && (!pair_any_q[2*half] || (pair_nu_q[2*half+1] < pair_nu_q[2*half]));
          half_any_q[half]   <= pair_any_q[2*half] || pair_any_q[2*half+1];
          half_index_q[half] <= {take_upper, pair_pick_q[2*half+take_upper]};
          half_nu_q[half]    <= take_upper ? pair_nu_q[2*half+1] : pair_nu_q[2*half];
        end
      end
    end

    assign pivot_upper  = half_any_q[1] && (!half_any_q[0] || (half_nu_q[1] < half_nu_q[0]));
    assign choice_valid = half_valid_q;

    always_ff @(posedge clk) begin
      if (half_valid_q) begin
        pivot_active_q <= |half_any_q;
        if (!(|half_any_q)) begin
          pivot_q <= PERM_BITS'(STEP);
        end else if (pivot_upper) begin
          pivot_q <= {1'b1, half_index_q[1]};
        end else begin
          pivot_q <= {1'b0, half_index_q[0]};
        end
      end
    end
  end else begin : g_pivot_pair
    logic pivot_upper;

    assign pivot_upper  = pair_any_q[1] && (!pair_any_q[0] || (pair_nu_q[1] < pair_nu_q[0]));
    assign choice_valid = pair_valid_q;

    always_ff @(posedge clk) begin
      if (pair_valid_q) begin
        pivot_active_q <= |pair_any_q;
        if (!(|pair_any_q)) begin
          pivot_q <= PERM_BITS'(STEP);
        end else if (pivot_upper) begin
          pivot_q <= {1'b1, pair_pick_q[1]};
        end else begin
          pivot_q <= {1'b0, pair_pick_q[0]};
        end
      end
    end
  end

  // reciprocal square root of the pivot norm, zero for a null column
  logic [NORM_W-1:0] pivot_norm;
  logic null_q;
  logic y_valid;
  logic [Y_W-1:0] y_raw;
  logic [Y_W-1:0] y_used;
  logic signed [S_W-1:0] y_shift;

  assign pivot_norm = norm_q[pivot_q];

  anp_qr_rsqrt #(
      .X_W(NORM_W)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pivot_valid_q),
      .in_x     (pivot_norm),
      .out_valid(y_valid),
      .out_y    (y_raw),
      .out_s    (y_shift)
  );

  always_ff @(posedge clk) begin
    if (pivot_valid_q) begin
      null_q <= !pivot_active_q || (pivot_norm < NORM_W'(NULL_NORM));
    end
  end

  assign y_used = null_q ? '0 : y_raw;

  // group state out, passed on at the pivot and completed at the end of pass 1
  step_ctx_t ctx_out_q;
  qr_res_t own_q;
  logic [LAYERS_MAX-1:0] remaining_out;

  always_comb begin
    remaining_out = ctx_in_q.remaining;
    if (pivot_active_q) begin
      remaining_out[pivot_q] = 1'b0;
    end
  end

  for (genvar step = 0; step < LAYERS_MAX; step++) begin : g_res
    if (step < STEP) begin : g_pass
      qr_res_t in_q;
      qr_res_t out_q;

      always_ff @(posedge clk) begin
        if (group_first) begin
          in_q <= prev_step_res[step];
        end
      end

      always_ff @(posedge clk) begin
        if (pivot_valid_q) begin
          out_q <= in_q;
        end
      end

      assign step_next_res[step] = out_q;
    end else if (step == STEP) begin : g_own
      assign step_next_res[step] = own_q;
    end else begin : g_none
      assign step_next_res[step] = '0;
    end
  end

  // pass 1 reads the rows for q and r, pass 2 for the projection. Both share one
  // read port and one multiplier set, so pass 2 must end before the next group's
  // pass 1 starts, one group of beats (32 or 64 cycles) after this one.
  logic p1_active_q;
  logic [ROW_W-1:0] p1_row_q;
  logic p2_mul_active_q;
  logic [ROW_W-1:0] p2_mul_row_q;
  logic p2_read_active_q;
  logic [ROW_W-1:0] p2_read_row_q;
  logic r_done_q;

  assign ram_read_en = p1_active_q || p2_read_active_q;
  assign rd_row = p1_active_q ? p1_row_q : p2_read_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_active_q      <= 1'b0;
      p1_row_q         <= '0;
      p2_mul_active_q  <= 1'b0;
      p2_mul_row_q     <= '0;
      p2_read_active_q <= 1'b0;
      p2_read_row_q    <= '0;
    end else begin
      if (y_valid) begin
        p1_active_q <= 1'b1;
        p1_row_q    <= '0;
      end else if (p1_active_q) begin
        p1_active_q <= (p1_row_q != ROW_W'(LAST_ROW));
        p1_row_q    <= p1_row_q + 1'b1;
      end
      if (r_done_q) begin
        p2_mul_active_q <= 1'b1;
        p2_mul_row_q    <= '0;
      end else if (p2_mul_active_q) begin
        p2_mul_active_q <= (p2_mul_row_q != ROW_W'(LAST_ROW));
        p2_mul_row_q    <= p2_mul_row_q + 1'b1;
      end
      p2_read_active_q <= p2_mul_active_q;
      p2_read_row_q    <= p2_mul_row_q;
    end
  end

  always_ff @(posedge clk) begin
    if (y_valid) begin
      rd_bank_q <= !wr_bank_q;
    end
  end

  // q = sat_16(rnd(a * y, 18 - s)) on the pivot column
  logic fetch_valid_q;
  logic [ROW_W-1:0] fetch_row_q;
  logic qprod_valid_q;
  logic [ROW_W-1:0] qprod_row_q;
  logic signed [QPROD_W-1:0] qprod_re_q;
  logic signed [QPROD_W-1:0] qprod_im_q;
  row_t row_delay_q[2];
  logic q_valid_q;
  logic [ROW_W-1:0] q_row_q;
  cplx16_t q_q;
  logic signed [QH_W:0] q_conj_im_q;
  logic [4:0] q_shift;
  acc_t q_half;
  cplxa_t pivot_value;
  logic signed [Y_W:0] y_signed;

  assign pivot_value = ram_read_data[pivot_q];
  assign y_signed = $signed({1'b0, y_used});
  assign q_shift = 5'(6'sd18 - y_shift);
  assign q_half = acc_t'(1) <<< (q_shift - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      qprod_valid_q <= 1'b0;
      q_valid_q     <= 1'b0;
    end else begin
      fetch_valid_q <= p1_active_q;
      qprod_valid_q <= fetch_valid_q;
      q_valid_q     <= qprod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_active_q) begin
      fetch_row_q <= p1_row_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      qprod_row_q    <= fetch_row_q;
      qprod_re_q     <= pivot_value.re * y_signed;
      qprod_im_q     <= pivot_value.im * y_signed;
      row_delay_q[0] <= ram_read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (qprod_valid_q) begin
      q_row_q        <= qprod_row_q;
      q_q.re         <= sat_q((acc_t'(qprod_re_q) + q_half) >>> q_shift);
      q_q.im         <= sat_q((acc_t'(qprod_im_q) + q_half) >>> q_shift);
      // the inverted product rounds to exactly -q.im, so no negation follows
      q_conj_im_q    <= sat_q_negated((~acc_t'(qprod_im_q) + q_half) >>> q_shift);
      row_delay_q[1] <= row_delay_q[0];
    end
  end

  // q of this group, read back in order by pass 2
  cplx16_t q_list_q[NUM_ROWS];
  logic q_list_shift;

  assign q_list_shift = q_valid_q || p2_mul_active_q;

  always_ff @(posedge clk) begin
    if (q_list_shift) begin
      for (int row = 0; row < NUM_ROWS - 1; row++) begin
        q_list_q[row] <= q_list_q[row+1];
      end
      q_list_q[NUM_ROWS-1] <= q_q;
    end
  end

  // shared products: conj(q) * a in pass 1, q * t in pass 2
  logic signed [QH_W-1:0] mul_q_re;
  logic signed [QH_W:0] mul_q_im;
  cplxa_t mul_operand[LAYERS_MAX];
  logic prod_valid_q;
  logic prod_pass2_q;
  // one keep flag a layer and part, to split its fanout over the sums
  logic [LAYERS_MAX-1:0][1:0] prod_keep_q;
  acc_t prod_half_q;
  logic prod_last_q;
  logic [ROW_W-1:0] prod_row_q;
  logic signed [PROD_W-1:0] prod_rr_q[LAYERS_MAX];
  logic signed [PROD_W-1:0] prod_ii_q[LAYERS_MAX];
  logic signed [PROD_W-1:0] prod_ri_q[LAYERS_MAX];
  logic signed [PROD_W-1:0] prod_ir_q[LAYERS_MAX];
  logic [LAYERS_MAX-1:0][T_W-1:0] t_re;
  logic [LAYERS_MAX-1:0][T_W-1:0] t_im;

  assign mul_q_re = p2_mul_active_q ? q_list_q[0].re : q_q.re;
  assign mul_q_im = p2_mul_active_q ? (QH_W + 1)'(q_list_q[0].im) : q_conj_im_q;

  for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_operand
    assign mul_operand[layer].re = p2_mul_active_q ? A_W'($signed(
        t_re[layer]
    )) : row_delay_q[1][layer].re;
    assign mul_operand[layer].im = p2_mul_active_q ? A_W'($signed(
        t_im[layer]
    )) : row_delay_q[1][layer].im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= q_valid_q || p2_mul_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (q_valid_q || p2_mul_active_q) begin
      prod_pass2_q <= p2_mul_active_q;
      prod_row_q   <= p2_mul_active_q ? p2_mul_row_q : q_row_q;
      prod_keep_q  <= {(2 * LAYERS_MAX) {!p2_mul_active_q && (q_row_q != '0)}};
      prod_half_q  <= p2_mul_active_q ? PROJ_HALF : R_HALF;
      prod_last_q  <= !p2_mul_active_q && (q_row_q == ROW_W'(LAST_ROW));
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        prod_rr_q[layer] <= mul_q_re * mul_operand[layer].re;
        prod_ii_q[layer] <= mul_q_im * mul_operand[layer].im;
        prod_ri_q[layer] <= mul_q_re * mul_operand[layer].im;
        prod_ir_q[layer] <= mul_q_im * mul_operand[layer].re;
      end
    end
  end

  // sums: accumulate r over the rows in pass 1, round q * t in pass 2
  logic sum_valid_q;
  logic [ROW_W-1:0] sum_row_q;
  acc_t sum_re_q[LAYERS_MAX];
  acc_t sum_im_q[LAYERS_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      r_done_q    <= 1'b0;
    end else begin
      sum_valid_q <= prod_valid_q && prod_pass2_q;
      r_done_q    <= prod_valid_q && prod_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      sum_row_q <= prod_row_q;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        sum_re_q[layer] <= (prod_keep_q[layer][0] ? sum_re_q[layer] : prod_half_q)
            + acc_t'(prod_rr_q[layer]) - acc_t'(prod_ii_q[layer]);
        sum_im_q[layer] <= (prod_keep_q[layer][1] ? sum_im_q[layer] : prod_half_q)
            + acc_t'(prod_ri_q[layer]) + acc_t'(prod_ir_q[layer]);
      end
    end
  end

  // r of the remaining layers, R diagonal from the pivot column, q of the antennas
  logic diag_valid_q;
  logic [DIAG_SQUARE_W-1:0] diag_square_q;
  logic [LAYERS_MAX-1:0][R_SQUARE_W-1:0] r_square_q;
  logic signed [ACC_W-17:0] diag_round;

  assign diag_round = (ACC_W - 16)'((sum_re_q[pivot_q] + R_OFFSET) >>> 16);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_valid_q <= 1'b0;
    end else begin
      diag_valid_q <= r_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pivot_valid_q) begin
      own_q.perm <= pivot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_done_q) begin
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        if (ctx_out_q.remaining[layer]) begin
          own_q.r_layer[layer].re <= sat_q((sum_re_q[layer] + R_OFFSET) >>> 16);
          own_q.r_layer[layer].im <= sat_q((sum_im_q[layer] + R_OFFSET) >>> 16);
        end else begin
          own_q.r_layer[layer] <= '0;
        end
      end
      if (diag_round < 0) begin
        own_q.r_diag <= '0;
      end else if (diag_round > (ACC_W - 16)'((1 << (R_W - 1)) - 1)) begin
        own_q.r_diag <= R_W'((1 << (R_W - 1)) - 1);
      end else begin
        own_q.r_diag <= R_W'(diag_round);
      end
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        own_q.q[antenna] <= q_list_q[antenna];
      end
    end
  end

  // t for pass 2 and the norm downdate, the stored r itself without extra bits
  if (EXTRA_T == 0) begin : g_t_stored
    for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_layer
      assign t_re[layer] = own_q.r_layer[layer].re;
      assign t_im[layer] = own_q.r_layer[layer].im;
    end
  end else begin : g_t_own
    always_ff @(posedge clk) begin
      if (r_done_q) begin
        for (int layer = 0; layer < LAYERS_MAX; layer++) begin
          if (ctx_out_q.remaining[layer]) begin
            t_re[layer] <= sat_t(sum_re_q[layer] >>> T_SHIFT);
            t_im[layer] <= sat_t(sum_im_q[layer] >>> T_SHIFT);
          end else begin
            t_re[layer] <= '0;
            t_im[layer] <= '0;
          end
        end
      end
    end
  end

  // squares for the norm downdate and the bias split
  always_ff @(posedge clk) begin
    if (diag_valid_q) begin
      diag_square_q <= own_q.r_diag[R_W-2:0] * own_q.r_diag[R_W-2:0];
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        r_square_q[layer] <= R_SQUARE_W'(($signed(t_re[layer]) * $signed(t_re[layer])) +
                                         ($signed(t_im[layer]) * $signed(t_im[layer])));
      end
    end
  end

  logic update_valid_q;
  logic [BIAS_W:0] diag_minus_bias;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= diag_valid_q;
    end
  end

  assign diag_minus_bias = (BIAS_W + 1)'(diag_square_q) - (BIAS_W + 1)'(ctx_out_q.bias[pivot_q]);

  always_ff @(posedge clk) begin
    if (update_valid_q) begin
      if (diag_minus_bias[BIAS_W]) begin
        own_q.beta <= BETA_W'(diag_square_q);
        own_q.rho  <= '0;
      end else begin
        own_q.beta <= BETA_W'(ctx_out_q.bias[pivot_q]);
        own_q.rho  <= RHO_W'(diag_minus_bias);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pivot_valid_q) begin
      ctx_out_q.tag       <= ctx_in_q.tag;
      ctx_out_q.layers    <= ctx_in_q.layers;
      ctx_out_q.exponent  <= ctx_in_q.exponent;
      ctx_out_q.ns_mant   <= ctx_in_q.ns_mant;
      ctx_out_q.ns_exp    <= ctx_in_q.ns_exp;
      ctx_out_q.remaining <= remaining_out;
      ctx_out_q.bias      <= bias_in;
    end
  end

  // nu = max(0, nu - (|t|^2 << NU_SHIFT))
  for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_downdate
    logic [NORM_W:0] nu_next;

    assign nu_next = (NORM_W + 1)'(ctx_out_q.nu[layer]) - ((NORM_W + 1)'(r_square_q[layer]) << NU_SHIFT);

    always_ff @(posedge clk) begin
      if (pivot_valid_q) begin
        ctx_out_q.nu[layer] <= nu_in[layer];
      end else if (update_valid_q) begin
        ctx_out_q.nu[layer] <= nu_next[NORM_W] ? '0 : nu_next[NORM_W-1:0];
      end
    end
  end

  // the ped unit follows the group state
  if (QAM1024) begin : g_unit
    logic [PU_W-1:0] unit_in_q;
    logic [PU_W-1:0] unit_out_q;

    always_ff @(posedge clk) begin
      if (group_first) begin
        unit_in_q <= prev_step_ctx[$bits(step_ctx_t)+:PU_W];
      end
    end

    always_ff @(posedge clk) begin
      if (pivot_valid_q) begin
        unit_out_q <= unit_in_q;
      end
    end

    assign step_next_ctx = {unit_out_q, ctx_out_q};
  end else begin : g_state
    assign step_next_ctx = ctx_out_q;
  end

  // projected rows out: a - rnd(q * t, PROJ_SHIFT)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_next_valid <= 1'b0;
    end else begin
      step_next_valid <= sum_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      step_next_row <= sum_row_q;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        step_next_data[layer].re <= sat_a(
            acc_t'(ram_read_data[layer].re) - (sum_re_q[layer] >>> PROJ_SHIFT)
        );
        step_next_data[layer].im <= sat_a(
            acc_t'(ram_read_data[layer].im) - (sum_im_q[layer] >>> PROJ_SHIFT)
        );
      end
    end
  end

endmodule
