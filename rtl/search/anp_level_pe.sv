module anp_level_pe
  import anp_pkg::*;
#(
    parameter int LEVEL = 0,
    parameter int CHILDREN = (LEVEL < 2) ? CAP_TOP : CAP_LOW,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int LAYERS_MAX = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int LAYER = LEVEL / 2,
    localparam bit REAL_AXIS = (LEVEL % 2) == 0,
    localparam bit CANCEL = REAL_AXIS && (LEVEL > 1),
    localparam int AXIS_STAGE = CANCEL ? ((LAYER < NUM_LAYERS) ? 3 : 4) : 0,
    localparam int LATENCY = AXIS_STAGE + 6 + int'(PRIOR_INPUT)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         lane_pe_valid,
    input  logic                         lane_pe_first,
    input  logic                         lane_pe_last,
    input  logic        [       K_W-1:0] lane_pe_k,
    // an imaginary level has no use for z or r_off, a real one reads r_off of earlier layers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  lvl_ctx_t                     lane_pe_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lvl_parent_t [           1:0] lane_pe_parent,
    output logic                         pe_sort_valid,
    output logic                         pe_sort_first,
    output logic                         pe_sort_last,
    output logic        [       K_W-1:0] pe_sort_k,
    output surv_t       [2*CHILDREN-1:0] pe_sort_block
);

  // build check
  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_layers_max_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  if (LEVEL >= 2 * LAYERS_MAX) begin : g_level_check
    $error("LEVEL lies beyond the levels of the build");
  end

  // stage numbers
  localparam int MUL_STAGE = AXIS_STAGE + 1;
  localparam int GRID_STAGE = AXIS_STAGE + 2;
  localparam int SELECT_STAGE = AXIS_STAGE + 3;
  localparam int SQUARE_STAGE = AXIS_STAGE + 4;
  // the build with priors sums the parts in a stage of its own
  localparam int SUM_STAGE = AXIS_STAGE + 5;
  localparam int OUT_STAGE = AXIS_STAGE + 5 + int'(PRIOR_INPUT);

  // widths
  localparam int PAIR_W = SLOT_IDX_W - 1;
  localparam int RESIDUAL_W = u_width(QAM1024, LAYERS_MAX);
  localparam int AXIS_Z_W = z_width(QAM1024, LAYERS_MAX);
  localparam bit COARSE = LAYERS_MAX > NUM_LAYERS;
  localparam int W_W = RESIDUAL_W + R_W + 1;
  localparam int POINTS = QAM1024 ? 32 : (QAM256 ? 16 : 8);
  localparam int POINT_W = $clog2(POINTS);
  localparam int COUNT_W = POINT_W + 1;
  localparam int RANKS_W = RANK_W + 1;
  localparam int SYMBOL_W = sym_width(QAM256, QAM1024);
  localparam int MODULATION_W = QAM1024 ? MOD_CODE_W : MOD_W;
  localparam int OFFSET_W = QAM1024 ? 5 : 4;
  localparam int THRESHOLD_W = RHO_W + POINT_W;
  localparam int STEP_W = R_W + POINT_W;
  localparam int E_W = RESIDUAL_W + 1;
  localparam int BIAS_W = BETA_W + 2 * POINT_W;
  localparam int FIT_W = (PED_SHIFT + PED_W + 1) / 2 + 1;
  localparam int LOW_W = FIT_W / 2;
  localparam int HIGH_W = FIT_W - LOW_W;
  localparam int HALVES_W = 2 * HIGH_W - 1 + 2 * LOW_W;
  localparam int CROSS_W = HIGH_W + LOW_W;
  localparam int TOTAL_W = ((BIAS_W > HALVES_W) ? BIAS_W : HALVES_W) + 2;
  localparam int SCALED_BIAS_W = PED_SHIFT + PED_W + 1 + int'(COARSE);
  localparam int SCALED_W = PED_SHIFT + PED_W + 3 + int'(COARSE);
  // with priors the whole error is squared, in a signed high and an unsigned low half
  localparam int PRIOR_LOW_W = (E_W + 1) / 2;
  localparam int PRIOR_HIGH_W = E_W - PRIOR_LOW_W;
  localparam int PRIOR_HALVES_W = 2 * PRIOR_HIGH_W - 1 + 2 * PRIOR_LOW_W;
  localparam int PRIOR_CROSS_W = PRIOR_HIGH_W + PRIOR_LOW_W;
  localparam int SHIFT_MAX = PED_SHIFT + int'(COARSE) + PED_DOWN_MAX;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int PLACED_W = PED_W + SHIFT_MAX;
  localparam int PRIOR_PARTS_W = (PRIOR_HALVES_W > BIAS_W) ? PRIOR_HALVES_W : BIAS_W;
  localparam int PRIOR_TOTAL_W = ((PRIOR_PARTS_W > PLACED_W) ? PRIOR_PARTS_W : PLACED_W) + 2;
  localparam int SELECT_BIAS_W = (QAM1024 && !PRIOR_INPUT) ? SCALED_BIAS_W : BIAS_W;
  localparam int SQUARE_HALVES_W = PRIOR_INPUT ? PRIOR_HALVES_W : (QAM1024 ? SCALED_W : HALVES_W);
  localparam int SQUARE_CROSS_W = PRIOR_INPUT ? PRIOR_CROSS_W : (QAM1024 ? SCALED_W : CROSS_W);
  localparam int SQUARE_BASE_W = PRIOR_INPUT ? PLACED_W : (QAM1024 ? SCALED_W : TOTAL_W);
  localparam int CROSS_SHIFT = QAM1024 ? LOW_W + 1 : 0;
  localparam int MAGNITUDES = POINTS / 2;
  localparam int TOP_SQUARE = (POINTS - 1) * (POINTS - 1);
  // an 8-point grid biases a 256-QAM layer as 64-QAM
  localparam int QAM256_SQUARE = QAM256 ? 225 : TOP_SQUARE;
  localparam int GRID = 2 * POINTS - 1;
  localparam int CAP = (LEVEL < 2) ? CAP_TOP : CAP_LOW;

  // symbols are held at the width of the build and widened at the output
  typedef struct packed {
    logic signed [SYMBOL_W-1:0] im;
    logic signed [SYMBOL_W-1:0] re;
  } symbol_t;

  typedef struct packed {
    logic signed [AXIS_Z_W-1:0] im;
    logic signed [AXIS_Z_W-1:0] re;
  } axis_z_t;

  typedef struct packed {
    logic invalid;
    logic [PED_W-1:0] ped;
    symbol_t [LAYERS_MAX-1:0] x;
    logic signed [RESIDUAL_W-1:0] u_im;
  } parent_t;

  typedef struct packed {
    skey_t key;
    symbol_t [LAYERS_MAX-1:0] x;
    logic signed [RESIDUAL_W-1:0] u_im;
  } child_t;

  typedef struct packed {
    logic used;
    logic narrow;
    logic [MODULATION_W-1:0] modulation;
    logic [R_W-1:0] r_diag;
    logic [BETA_W-1:0] beta;
    logic [RHO_W-1:0] rho;
  } params_t;

  function automatic symbol_t [LAYERS_MAX-1:0] narrow_symbols(input sym_t [NUM_LAYERS_MAX-1:0] x);
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      narrow_symbols[layer].re = SYMBOL_W'(x[layer].re);
      narrow_symbols[layer].im = SYMBOL_W'(x[layer].im);
    end
  endfunction

  function automatic surv_t widen_child(input child_t child);
    widen_child = '0;
    widen_child.key = child.key;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      widen_child.pay.x[layer].re = SYM_W_MAX'(child.x[layer].re);
      widen_child.pay.x[layer].im = SYM_W_MAX'(child.x[layer].im);
    end
    widen_child.pay.u_im = U_W_MAX'(child.u_im);
  endfunction

  // point index of a child rank in the zigzag order, local to the constellation
  function automatic logic [POINT_W-1:0] rank_point(input logic [POINT_W-1:0] nearest,
                                                    input logic up, input logic [POINT_W-1:0] top,
                                                    input int rank);
    logic [COUNT_W-1:0] above_count;
    logic [COUNT_W-1:0] below_count;
    logic [COUNT_W-1:0] first_side;
    logic [COUNT_W-1:0] second_side;
    logic [COUNT_W-1:0] shortest;
    logic [POINT_W-1:0] magnitude;
    logic [COUNT_W-1:0] rank_value;
    logic               toward_up;
    rank_value  = COUNT_W'(rank);
    above_count = {1'b0, top} - {1'b0, nearest};
    below_count = {1'b0, nearest};
    first_side  = up ? above_count : below_count;
    second_side = up ? below_count : above_count;
    shortest    = (first_side < second_side) ? first_side : second_side;
    if (rank == 0) begin
      magnitude = '0;
      toward_up = up;
    end else if ({1'b0, rank_value} <= {shortest, 1'b0}) begin
      magnitude = POINT_W'((rank + 1) / 2);
      toward_up = (rank % 2 == 1) ? up : !up;
    end else if (first_side < second_side) begin
      magnitude = POINT_W'(rank_value - first_side);
      toward_up = !up;
    end else begin
      magnitude = POINT_W'(rank_value - second_side);
      toward_up = up;
    end
    rank_point = toward_up ? nearest + magnitude : nearest - magnitude;
  endfunction

  // the build's own modulation code, zero-extended to the package code
  function automatic mod_e layer_modulation(input logic [MODULATION_W-1:0] modulation);
    layer_modulation = mod_e'(MOD_CODE_W'(modulation));
  endfunction

  // points per axis on the grid
  // an 8-point grid takes a 256-QAM layer as 64-QAM, which keeps the indices in range for a
  // layer that the commit check should have refused
  function automatic logic [COUNT_W-1:0] grid_points(input logic [MODULATION_W-1:0] modulation);
    if (QAM256 || layer_modulation(modulation) != MOD_QAM256) begin
      grid_points = COUNT_W'(axis_points(layer_modulation(modulation)));
    end else begin
      grid_points = COUNT_W'(POINTS);
    end
  endfunction

  // last point index of the axis, P - 1
  function automatic logic [POINT_W-1:0] axis_top(input logic [MODULATION_W-1:0] modulation);
    axis_top = POINT_W'(grid_points(modulation) - COUNT_W'(1));
  endfunction

  // grid index of local point 0, (POINTS - P) / 2
  function automatic logic [POINT_W-1:0] axis_offset(input logic [MODULATION_W-1:0] modulation);
    axis_offset = POINT_W'((COUNT_W'(POINTS) - grid_points(modulation)) >> 1);
  endfunction

  // (2m + 1)^2 for magnitude m
  function automatic int odd_square(input int magnitude);
    odd_square = (2 * magnitude + 1) * (2 * magnitude + 1);
  endfunction

  // error outside FIT_W - floor((p + 1 - c)/2) signed bits, whose scaled square saturates the PED
  function automatic logic error_over(input logic signed [E_W-1:0] error,
                                      input logic [PU_W-1:0] unit, input logic coarse);
    logic [PU_W:0] half;
    half = ({1'b0, unit} + (PU_W + 1)'(!coarse)) >> 1;
    error_over = 1'b0;
    for (int index = FIT_W - 1 - (PED_UNIT_MAX + 1) / 2; index < E_W - 1; index++) begin
      if (index >= FIT_W - 1 - int'(half) && error[index] != error[E_W-1]) begin
        error_over = 1'b1;
      end
    end
  endfunction

  // valid ranks, min(cap, P)
  function automatic logic [RANKS_W-1:0] rank_count(input logic [MODULATION_W-1:0] modulation,
                                                    input logic narrow);
    logic [COUNT_W-1:0] points;
    logic [COUNT_W-1:0] cap;
    points = grid_points(modulation);
    cap = (LEVEL == 2 && narrow) ? COUNT_W'(CAP_NARROW) : COUNT_W'(CAP);
    rank_count = RANKS_W'((points < cap) ? points : cap);
  endfunction

  // gray label bits of an axis value with the given bits an axis
  function automatic logic [AXIS_BITS_MAX-1:0] gray_label(input int symbol, input int bits);
    int magnitude;
    int step;
    gray_label = '0;
    gray_label[0] = symbol < 0;
    magnitude = (symbol < 0) ? -symbol : symbol;
    for (int n = 1; n < AXIS_BITS_MAX; n++) begin
      if (n < bits) begin
        step = 1 << (bits - n);
        gray_label[n] = magnitude > step;
        magnitude = (magnitude > step) ? magnitude - step : step - magnitude;
      end
    end
  endfunction

  // penalty of grid point p, the saturated sum of the penalties of the disagreeing label bits
  function automatic logic [PED_W-1:0] point_penalty(
      input aprior_t prior, input logic [MODULATION_W-1:0] modulation, input int point);
    logic [AXIS_BITS_MAX-1:0] label;
    logic [AXIS_BITS_MAX-1:0] counted;
    logic [PED_W:0] sum;
    label   = '0;
    counted = '0;
    for (int bits = 1; bits <= AXIS_BITS_MAX; bits++) begin
      if (grid_points(modulation) == COUNT_W'(1 << bits)) begin
        label   = gray_label(2 * point - POINTS + 1, bits);
        counted = AXIS_BITS_MAX'((1 << bits) - 1);
      end
    end
    sum = '0;
    for (int n = 0; n < AXIS_BITS_MAX; n++) begin
      if (counted[n] && label[n] != prior.bits[n].neg) begin
        sum += (PED_W + 1)'(prior.bits[n].pen);
      end
    end
    point_penalty = sum[PED_W] ? PED_MAX : sum[PED_W-1:0];
  endfunction

  // control pipeline
  logic                 stage_valid [     LATENCY];
  logic                 stage_first [     LATENCY];
  logic                 stage_last  [     LATENCY];
  logic    [   K_W-1:0] stage_k     [     LATENCY];
  logic    [PAIR_W-1:0] stage_pair  [     LATENCY];
  parent_t [       1:0] stage_parent[     LATENCY];
  params_t              stage_params[AXIS_STAGE+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= lane_pe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_pe_valid) begin
      stage_first[0] <= lane_pe_first;
      stage_last[0]  <= lane_pe_last;
      stage_k[0]     <= lane_pe_k;
      stage_pair[0]  <= lane_pe_first ? '0 : stage_pair[0] + PAIR_W'(1);
      for (int side = 0; side < 2; side++) begin
        stage_parent[0][side] <= '{
            invalid: lane_pe_parent[side].invalid,
            ped: lane_pe_parent[side].ped,
            x: narrow_symbols(lane_pe_parent[side].pay.x),
            u_im: lane_pe_parent[side].pay.u_im[RESIDUAL_W-1:0]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_pe_valid && lane_pe_first) begin
      stage_params[0] <= '{
          used: lane_pe_ctx.used,
          narrow: lane_pe_ctx.narrow,
          modulation: lane_pe_ctx.modulation[MODULATION_W-1:0],
          r_diag: lane_pe_ctx.r_diag,
          beta: lane_pe_ctx.beta,
          rho: lane_pe_ctx.rho
      };
    end
  end

  for (genvar stage = 1; stage < LATENCY; stage++) begin : g_control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[stage] <= 1'b0;
      end else begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        stage_first[stage]  <= stage_first[stage-1];
        stage_last[stage]   <= stage_last[stage-1];
        stage_k[stage]      <= stage_k[stage-1];
        stage_pair[stage]   <= stage_pair[stage-1];
        stage_parent[stage] <= stage_parent[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage <= AXIS_STAGE; stage++) begin : g_params
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1] && stage_first[stage-1]) begin
        stage_params[stage] <= stage_params[stage-1];
      end
    end
  end

  // ped unit of the vector, scaled in at the select and square stages
  logic [PU_W-1:0] select_unit;

  if (QAM1024 || PRIOR_INPUT) begin : g_unit
    logic [PU_W-1:0] stage_unit[AXIS_STAGE+1];
    logic [PU_W-1:0] mul_unit;
    logic [PU_W-1:0] grid_unit;

    always_ff @(posedge clk) begin
      if (lane_pe_valid && lane_pe_first) begin
        stage_unit[0] <= lane_pe_ctx.ped_unit;
      end
    end

    for (genvar stage = 1; stage <= AXIS_STAGE; stage++) begin : g_axis
      always_ff @(posedge clk) begin
        if (stage_valid[stage-1] && stage_first[stage-1]) begin
          stage_unit[stage] <= stage_unit[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[AXIS_STAGE] && stage_first[AXIS_STAGE]) begin
        mul_unit <= stage_unit[AXIS_STAGE];
      end
      if (stage_valid[MUL_STAGE] && stage_first[MUL_STAGE]) begin
        grid_unit <= mul_unit;
      end
      if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
        select_unit <= grid_unit;
      end
    end
  end else begin : g_no_unit
    assign select_unit = '0;
  end

  // ped coarsening of the vector, one bit for a job of 5 to 8 layers
  logic select_coarse;
  logic square_coarse;

  if (COARSE) begin : g_coarse
    logic stage_coarse[AXIS_STAGE+1];
    logic mul_coarse;
    logic grid_coarse;

    always_ff @(posedge clk) begin
      if (lane_pe_valid && lane_pe_first) begin
        stage_coarse[0] <= lane_pe_ctx.coarse;
      end
    end

    for (genvar stage = 1; stage <= AXIS_STAGE; stage++) begin : g_axis
      always_ff @(posedge clk) begin
        if (stage_valid[stage-1] && stage_first[stage-1]) begin
          stage_coarse[stage] <= stage_coarse[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[AXIS_STAGE] && stage_first[AXIS_STAGE]) begin
        mul_coarse <= stage_coarse[AXIS_STAGE];
      end
      if (stage_valid[MUL_STAGE] && stage_first[MUL_STAGE]) begin
        grid_coarse <= mul_coarse;
      end
      if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
        select_coarse <= grid_coarse;
      end
      if (stage_valid[SELECT_STAGE] && stage_first[SELECT_STAGE]) begin
        square_coarse <= select_coarse;
      end
    end
  end else begin : g_no_coarse
    assign select_coarse = 1'b0;
    assign square_coarse = 1'b0;
  end

  // axis value and carried imaginary residual
  logic signed [RESIDUAL_W-1:0] axis_v0  [2];
  logic signed [RESIDUAL_W-1:0] axis_u_im[2];

  if (CANCEL) begin : g_cancel
    symbol_t [1:0][LAYERS_MAX-1:0] parent_x;

    assign parent_x[0] = stage_parent[0][0].x;
    assign parent_x[1] = stage_parent[0][1].x;

    anp_level_cancel #(
        .LAYER     (LAYER),
        .SYMBOL_W  (SYMBOL_W),
        .QAM1024   (QAM1024),
        .LAYERS_MAX(LAYERS_MAX)
    ) u_cancel (
        .clk              (clk),
        .lane_cancel_valid(lane_pe_valid),
        .lane_cancel_first(lane_pe_first),
        .lane_cancel_r_off(lane_pe_ctx.r_off[LAYER-1:0]),
        .lane_cancel_z    (lane_pe_ctx.z),
        .stage_valid_in   (stage_valid[0]),
        .stage_first_in   (stage_first[0]),
        .stage_x_in       (parent_x),
        .stage_valid_prod (stage_valid[1]),
        .stage_first_prod (stage_first[1]),
        .stage_valid_sum  (stage_valid[2]),
        .stage_valid_tree (stage_valid[3]),
        .cancel_pe_v0     (axis_v0),
        .cancel_pe_u_im   (axis_u_im)
    );
  end else if (REAL_AXIS) begin : g_top
    axis_z_t z_in;

    always_ff @(posedge clk) begin
      if (lane_pe_valid && lane_pe_first) begin
        z_in.re <= lane_pe_ctx.z.re[AXIS_Z_W-1:0];
        z_in.im <= lane_pe_ctx.z.im[AXIS_Z_W-1:0];
      end
    end

    for (genvar side = 0; side < 2; side++) begin : g_side
      assign axis_v0[side]   = RESIDUAL_W'(z_in.re);
      assign axis_u_im[side] = RESIDUAL_W'(z_in.im);
    end
  end else begin : g_imaginary
    for (genvar side = 0; side < 2; side++) begin : g_side
      assign axis_v0[side]   = stage_parent[0][side].u_im;
      assign axis_u_im[side] = stage_parent[0][side].u_im;
    end
  end

  // w = v0 * r, grid constants beside
  logic signed [         W_W-1:0] mul_w            [         2];
  logic signed [  RESIDUAL_W-1:0] mul_v0           [         2];
  logic signed [  RESIDUAL_W-1:0] mul_u_im         [         2];
  logic        [ THRESHOLD_W-1:0] mul_rho_odd      [MAGNITUDES];
  logic signed [   THRESHOLD_W:0] mul_minus_rho_odd[MAGNITUDES];
  logic        [      STEP_W-1:0] mul_step_odd     [MAGNITUDES];
  logic                           mul_used;
  logic                           mul_narrow;
  logic        [MODULATION_W-1:0] mul_modulation;
  logic        [      BETA_W-1:0] mul_beta;
  logic        [ THRESHOLD_W-1:0] axis_rho_odd     [MAGNITUDES];

  for (genvar magnitude = 0; magnitude < MAGNITUDES; magnitude++) begin : g_rho_odd
    assign axis_rho_odd[magnitude] = stage_params[AXIS_STAGE].rho * THRESHOLD_W'(2 * magnitude + 1);
  end

  always_ff @(posedge clk) begin
    if (stage_valid[AXIS_STAGE]) begin
      for (int side = 0; side < 2; side++) begin
        mul_w[side]    <= axis_v0[side] * $signed({1'b0, stage_params[AXIS_STAGE].r_diag});
        mul_v0[side]   <= axis_v0[side];
        mul_u_im[side] <= axis_u_im[side];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[AXIS_STAGE] && stage_first[AXIS_STAGE]) begin
      for (int magnitude = 0; magnitude < MAGNITUDES; magnitude++) begin
        mul_rho_odd[magnitude] <= axis_rho_odd[magnitude];
        mul_minus_rho_odd[magnitude] <= -$signed({1'b0, axis_rho_odd[magnitude]});
        mul_step_odd[magnitude] <= stage_params[AXIS_STAGE].r_diag * STEP_W'(2 * magnitude + 1);
      end
      mul_used       <= stage_params[AXIS_STAGE].used;
      mul_narrow     <= stage_params[AXIS_STAGE].narrow;
      mul_modulation <= stage_params[AXIS_STAGE].modulation;
      mul_beta       <= stage_params[AXIS_STAGE].beta;
    end
  end

  // threshold compares and errors of every grid point
  logic        [        GRID-1:0] grid_above          [         2];
  logic signed [         E_W-1:0] grid_error          [         2] [POINTS];
  logic signed [  RESIDUAL_W-1:0] grid_u_im           [         2];
  logic        [      BIAS_W-1:0] grid_bias           [MAGNITUDES];
  logic                           grid_used;
  logic                           grid_narrow;
  logic        [MODULATION_W-1:0] grid_modulation;
  logic        [ THRESHOLD_W-1:0] grid_threshold      [    POINTS];
  logic signed [   THRESHOLD_W:0] grid_minus_threshold[    POINTS];

  // rho * t and -rho * t for t = 0..POINTS-1, even t from a shifted odd multiple
  assign grid_threshold[0] = '0;
  assign grid_minus_threshold[0] = '0;
  for (genvar t = 1; t < POINTS; t++) begin : g_threshold
    localparam int SHIFT = (t % 16 == 0) ? 4 : (t % 8 == 0) ? 3 : (t % 4 == 0) ? 2
        : (t % 2 == 0) ? 1 : 0;
    localparam int ODD_PART = t >> SHIFT;
    assign grid_threshold[t] = mul_rho_odd[(ODD_PART-1)/2] << SHIFT;
    assign grid_minus_threshold[t] = mul_minus_rho_odd[(ODD_PART-1)/2] <<< SHIFT;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[MUL_STAGE]) begin
      for (int side = 0; side < 2; side++) begin
        for (int t = -(POINTS - 1); t < POINTS; t++) begin
          if (t < 0) begin
            grid_above[side][t+POINTS-1] <= mul_w[side] > W_W'(grid_minus_threshold[-t]);
          end else begin
            grid_above[side][t+POINTS-1] <= mul_w[side] >
                $signed({{(W_W - THRESHOLD_W) {1'b0}}, grid_threshold[t]});
          end
        end
        for (int point = 0; point < POINTS; point++) begin
          if (point < MAGNITUDES) begin
            grid_error[side][point] <= E_W'(mul_v0[side]) +
                E_W'($signed({1'b0, mul_step_odd[MAGNITUDES-1-point]}));
          end else begin
            grid_error[side][point] <= E_W'(mul_v0[side]) -
                E_W'($signed({1'b0, mul_step_odd[point-MAGNITUDES]}));
          end
        end
        grid_u_im[side] <= mul_u_im[side];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[MUL_STAGE] && stage_first[MUL_STAGE]) begin
      grid_used       <= mul_used;
      grid_narrow     <= mul_narrow;
      grid_modulation <= mul_modulation;
    end
  end

  // beta * (S^2 - m^2) for odd m, taken modulo 2^BIAS_W where m lies past S
  mod_e mul_layer_modulation;

  assign mul_layer_modulation = layer_modulation(mul_modulation);

  always_ff @(posedge clk) begin
    if (stage_valid[MUL_STAGE] && stage_first[MUL_STAGE]) begin
      for (int magnitude = 0; magnitude < MAGNITUDES; magnitude++) begin
        case (mul_layer_modulation)
          MOD_QPSK: grid_bias[magnitude] <= mul_beta * BIAS_W'(1 - odd_square(magnitude));
          MOD_QAM16: grid_bias[magnitude] <= mul_beta * BIAS_W'(9 - odd_square(magnitude));
          MOD_QAM64: grid_bias[magnitude] <= mul_beta * BIAS_W'(49 - odd_square(magnitude));
          MOD_QAM256:
          grid_bias[magnitude] <= mul_beta * BIAS_W'(QAM256_SQUARE - odd_square(magnitude));
          default: grid_bias[magnitude] <= mul_beta * BIAS_W'(TOP_SQUARE - odd_square(magnitude));
        endcase
      end
    end
  end

  // priors of the axis and the vector's down shift, and the penalty table ahead of the select stage
  logic grid_prior_en;

  if (PRIOR_INPUT) begin : g_prior
    typedef struct packed {
      logic            prior_en;
      logic [PD_W-1:0] down;
      aprior_t         prior;
    } prior_params_t;

    prior_params_t             stage_prior [AXIS_STAGE+1];
    prior_params_t             mul_prior;
    prior_params_t             grid_prior;
    logic          [PED_W-1:0] select_table[      POINTS];
    logic          [ PD_W-1:0] select_down;

    always_ff @(posedge clk) begin
      if (lane_pe_valid && lane_pe_first) begin
        stage_prior[0] <= '{
            prior_en: lane_pe_ctx.prior_en,
            down: lane_pe_ctx.ped_down,
            prior: lane_pe_ctx.prior[REAL_AXIS?0 : 1]
        };
      end
    end

    for (genvar stage = 1; stage <= AXIS_STAGE; stage++) begin : g_axis
      always_ff @(posedge clk) begin
        if (stage_valid[stage-1] && stage_first[stage-1]) begin
          stage_prior[stage] <= stage_prior[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[AXIS_STAGE] && stage_first[AXIS_STAGE]) begin
        mul_prior <= stage_prior[AXIS_STAGE];
      end
      if (stage_valid[MUL_STAGE] && stage_first[MUL_STAGE]) begin
        grid_prior <= mul_prior;
      end
    end

    assign grid_prior_en = grid_prior.prior_en;

    always_ff @(posedge clk) begin
      if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
        for (int point = 0; point < POINTS; point++) begin
          select_table[point] <= point_penalty(grid_prior.prior, grid_modulation, point);
        end
        select_down <= grid_prior.down;
      end
    end
  end else begin : g_no_prior
    assign grid_prior_en = 1'b0;
  end

  // nearest point, side and child order
  logic                            select_valid       [         2] [CHILDREN];
  logic        [      POINT_W-1:0] select_point       [         2] [CHILDREN];
  logic signed [          E_W-1:0] select_error       [         2] [CHILDREN];
  logic signed [   RESIDUAL_W-1:0] select_u_im        [         2];
  logic        [SELECT_BIAS_W-1:0] select_bias        [MAGNITUDES];
  logic                            select_used;
  logic        [       POINTS-1:0] grid_boundary_mask;
  logic        [      POINT_W-1:0] grid_top;
  logic        [     OFFSET_W-1:0] grid_offset;
  logic        [      RANKS_W-1:0] grid_ranks;

  // the offset keeps 4 bits in the builds up to 256-QAM, the top one is zero on an 8-point grid
  assign grid_top = axis_top(grid_modulation);
  assign grid_offset = OFFSET_W'(axis_offset(grid_modulation));
  // a prior job enumerates 4 children at a narrow level 2 and keeps 2 of them at the output
  assign grid_ranks = rank_count(grid_modulation, grid_narrow && !grid_prior_en);

  // boundary b lies between grid points b-1 and b, threshold t = 2b - POINTS
  always_comb begin
    grid_boundary_mask = '0;
    for (int boundary = 1; boundary < POINTS; boundary++) begin
      grid_boundary_mask[boundary] = (OFFSET_W'(boundary) > grid_offset)
          && ((OFFSET_W + 1)'(boundary) <= (OFFSET_W + 1)'(grid_offset) + (OFFSET_W + 1)'(grid_top));
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_select
    logic [POINT_W-1:0] nearest;
    logic [POINT_W-1:0] nearest_point;
    logic               up;

    always_comb begin
      nearest = '0;
      for (int boundary = 1; boundary < POINTS; boundary++) begin
        nearest += POINT_W'(grid_boundary_mask[boundary] && grid_above[side][2*boundary-1]);
      end
    end

    assign nearest_point = POINT_W'(grid_offset) + nearest;
    assign up = grid_above[side][{nearest_point, 1'b0}];

    for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_rank
      logic [POINT_W-1:0] point;

      assign point = POINT_W'(grid_offset) + rank_point(nearest, up, grid_top, rank);

      always_ff @(posedge clk) begin
        if (stage_valid[GRID_STAGE]) begin
          select_valid[side][rank] <= !stage_parent[GRID_STAGE][side].invalid
              && (RANKS_W'(rank) < grid_ranks);
          select_point[side][rank] <= point;
          select_error[side][rank] <= grid_error[side][point];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[GRID_STAGE]) begin
        select_u_im[side] <= grid_u_im[side];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
      select_used <= grid_used;
    end
  end

  // with a PED unit the bias is scaled by 2^p here, and a bias of 2^33 or more saturates alone
  // (2^34 in the 8-layer build, where a job of 5 to 8 layers drops one more bit)
  if (QAM1024 && !PRIOR_INPUT) begin : g_select_bias_1024
    always_ff @(posedge clk) begin
      if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
        for (int magnitude = 0; magnitude < MAGNITUDES; magnitude++) begin
          logic [BIAS_W+PED_UNIT_MAX-1:0] scaled;
          scaled = (BIAS_W + PED_UNIT_MAX)'(grid_bias[magnitude]) << g_unit.grid_unit;
          if (|scaled[BIAS_W+PED_UNIT_MAX-1:SCALED_BIAS_W-1]) begin
            select_bias[magnitude] <= SCALED_BIAS_W'(1) << (SCALED_BIAS_W - 1);
          end else begin
            select_bias[magnitude] <= scaled[SCALED_BIAS_W-1:0];
          end
        end
      end
    end
  end else begin : g_select_bias
    always_ff @(posedge clk) begin
      if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
        for (int magnitude = 0; magnitude < MAGNITUDES; magnitude++) begin
          select_bias[magnitude] <= grid_bias[magnitude];
        end
      end
    end
  end

  // squared error in parts, and parent PED plus bias, of each child
  // an error outside FIT_W bits has a square of 2^34 or more, which saturates the PED by itself,
  // so only FIT_W bits are squared, as high * high, high * low and low * low
  logic                              square_valid [2] [CHILDREN];
  logic        [        POINT_W-1:0] square_point [2] [CHILDREN];
  logic                              square_over  [2] [CHILDREN];
  logic        [SQUARE_HALVES_W-1:0] square_halves[2] [CHILDREN];
  logic signed [ SQUARE_CROSS_W-1:0] square_cross [2] [CHILDREN];
  logic        [  SQUARE_BASE_W-1:0] square_base  [2] [CHILDREN];
  logic signed [     RESIDUAL_W-1:0] square_u_im  [2];
  logic                              square_used;

  always_ff @(posedge clk) begin
    if (stage_valid[SELECT_STAGE]) begin
      for (int side = 0; side < 2; side++) begin
        for (int rank = 0; rank < CHILDREN; rank++) begin
          square_valid[side][rank] <= select_valid[side][rank];
          square_point[side][rank] <= select_point[side][rank];
        end
        square_u_im[side] <= select_u_im[side];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[SELECT_STAGE] && stage_first[SELECT_STAGE]) begin
      square_used <= select_used;
    end
  end

  // with the PED unit p the parts are scaled by 2^p here, so the output stage selects at bit
  // PED_SHIFT + c alone. An error outside FIT_W - floor((p + 1 - c)/2) bits saturates by itself,
  // which keeps every other sum below 2^(35 + c), so the parts are summed modulo 2^SCALED_W.
  // Without 1024-QAM p is zero and the cross part is shifted at the sum, which keeps its
  // register at CROSS_W bits
  if (!PRIOR_INPUT) begin : g_square
    always_ff @(posedge clk) begin
      if (stage_valid[SELECT_STAGE]) begin
        for (int side = 0; side < 2; side++) begin
          for (int rank = 0; rank < CHILDREN; rank++) begin
            logic        [ POINT_W-1:0] point;
            logic        [ POINT_W-2:0] magnitude;
            logic signed [     E_W-1:0] error;
            logic signed [  HIGH_W-1:0] high;
            logic        [   LOW_W-1:0] low;
            logic        [2*HIGH_W-2:0] high_square;
            logic        [ 2*LOW_W-1:0] low_square;
            logic signed [ CROSS_W-1:0] product;
            point = select_point[side][rank];
            magnitude = point[POINT_W-1] ? point[POINT_W-2:0] : ~point[POINT_W-2:0];
            error = select_error[side][rank];
            high = error[FIT_W-1:LOW_W];
            low = error[LOW_W-1:0];
            high_square = high * high;
            low_square = low * low;
            product = high * $signed({1'b0, low});
            square_over[side][rank] <= error_over(error, select_unit, select_coarse);
            square_halves[side][rank] <= SQUARE_HALVES_W'({high_square, low_square}) << select_unit;
            square_cross[side][rank] <= SQUARE_CROSS_W'(product) <<< (CROSS_SHIFT + int'(select_unit));
            square_base[side][rank] <= SQUARE_BASE_W'(select_bias[magnitude])
                + (SQUARE_BASE_W'(stage_parent[SELECT_STAGE][side].ped)
                   << (PED_SHIFT + int'(select_coarse)));
          end
        end
      end
    end
  end

  // path metric and child entries
  child_t [2*CHILDREN-1:0] out_block;
  child_t [2*CHILDREN-1:0] out_held;

  if (!PRIOR_INPUT) begin : g_plain_ped
    for (genvar side = 0; side < 2; side++) begin : g_out
      parent_t                  parent;
      logic    [SLOT_IDX_W-1:0] slot;

      assign parent = stage_parent[SQUARE_STAGE][side];
      assign slot   = {stage_pair[SQUARE_STAGE], 1'(side)};

      for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_rank
        logic    [     PED_W-1:0] ped;
        logic    [  SYMBOL_W-1:0] symbol;
        symbol_t [LAYERS_MAX-1:0] x;
        child_t                   child;

        // e^2 = high^2 * 2^(2 LOW_W) + 2 high low * 2^LOW_W + low^2
        // one clamp of PED + (e^2 + bias) / 2^PED_SHIFT equals clamping the increment and then the sum
        if (QAM1024) begin : g_scaled_sum
          // the low PED_SHIFT bits of total fall below the PED unit
          /* verilator lint_off UNUSEDSIGNAL */
          logic [SCALED_W-1:0] total;
          logic [SCALED_W-1:0] shifted;
          /* verilator lint_on UNUSEDSIGNAL */

          assign total = square_halves[side][rank] + SCALED_W'(square_cross[side][rank])
              + square_base[side][rank];
          assign shifted = total >> square_coarse;
          assign ped = (square_over[side][rank] || (|shifted[SCALED_W-1:PED_SHIFT+PED_W])) ? PED_MAX
              : shifted[PED_SHIFT+PED_W-1:PED_SHIFT];
        end else begin : g_sum
          logic signed [TOTAL_W-1:0] middle;
          // the low PED_SHIFT bits of total fall below the PED unit
          /* verilator lint_off UNUSEDSIGNAL */
          logic        [TOTAL_W-1:0] total;
          logic        [TOTAL_W-1:0] shifted;
          /* verilator lint_on UNUSEDSIGNAL */

          assign middle = TOTAL_W'(square_cross[side][rank]) <<< (LOW_W + 1);
          assign total = TOTAL_W'(square_halves[side][rank]) + middle + square_base[side][rank];
          assign shifted = total >> square_coarse;
          assign ped = (square_over[side][rank] || (|shifted[TOTAL_W-1:PED_SHIFT+PED_W])) ? PED_MAX
              : shifted[PED_SHIFT+PED_W-1:PED_SHIFT];
        end
        assign symbol = {
          ~square_point[side][rank][POINT_W-1], square_point[side][rank][POINT_W-2:0], 1'b1
        };

        always_comb begin
          x = parent.x;
          if (REAL_AXIS) begin
            x[LAYER].re = symbol;
          end else begin
            x[LAYER].im = symbol;
          end
        end

        // an unused layer passes each parent on as its own rank-0 child
        always_comb begin
          child.key.parent_slot = slot;
          child.key.child_rank  = RANK_W'(rank);
          if (!square_used) begin
            child.key.invalid = parent.invalid || (rank != 0);
            child.key.ped     = child.key.invalid ? PED_MAX : parent.ped;
            child.x           = parent.x;
            child.u_im        = parent.u_im;
          end else begin
            child.key.invalid = !square_valid[side][rank];
            child.key.ped     = square_valid[side][rank] ? ped : PED_MAX;
            child.x           = x;
            child.u_im        = square_u_im[side];
          end
        end

        assign out_block[side*CHILDREN+rank] = child;
      end
    end
  end else begin : g_prior_ped
    // PED = min(0xFFFF, PED_parent + T[s] + (delta >> (17 + c + d - p))) for every input. The
    // square stage places the parent PED plus the penalty at bit 17 + c + d - p, the sum stage
    // adds the whole square and the bias to it in two halves, and the output stage adds the low
    // half's carry and takes 16 bits from that bit.
    // A parent PED plus penalty of 0xFFFF or more saturates by itself and sets square_over

    // halves of the sum, whose four low parts add up to less than 4 * 2^PRIOR_SUM_LOW_W
    localparam int PRIOR_SUM_LOW_W = PRIOR_TOTAL_W / 2;
    localparam int PRIOR_SUM_HIGH_W = PRIOR_TOTAL_W - PRIOR_SUM_LOW_W;
    localparam int PRIOR_CARRY_W = 2;

    logic        [         SHIFT_W-1:0] select_shift;
    logic        [            PU_W-1:0] square_unit;
    logic        [            PD_W-1:0] square_down;
    logic        [          BIAS_W-1:0] square_bias  [2] [CHILDREN];
    logic                               sum_valid    [2] [CHILDREN];
    logic        [         POINT_W-1:0] sum_point    [2] [CHILDREN];
    logic                               sum_over     [2] [CHILDREN];
    logic        [ PRIOR_SUM_LOW_W-1:0] sum_low      [2] [CHILDREN];
    logic        [   PRIOR_CARRY_W-1:0] sum_carry    [2] [CHILDREN];
    logic        [PRIOR_SUM_HIGH_W-1:0] sum_high     [2] [CHILDREN];
    logic signed [      RESIDUAL_W-1:0] sum_u_im     [2];
    logic                               sum_used;
    logic        [         SHIFT_W-1:0] sum_shift;

    assign select_shift = SHIFT_W'(PED_SHIFT) + SHIFT_W'(select_coarse)
        + SHIFT_W'(g_prior.select_down) - SHIFT_W'(select_unit);

    // square parts, bias and placed parent PED plus penalty
    always_ff @(posedge clk) begin
      if (stage_valid[SELECT_STAGE]) begin
        for (int side = 0; side < 2; side++) begin
          for (int rank = 0; rank < CHILDREN; rank++) begin
            logic        [       POINT_W-1:0] point;
            logic        [       POINT_W-2:0] magnitude;
            logic signed [           E_W-1:0] error;
            logic signed [  PRIOR_HIGH_W-1:0] high;
            logic        [   PRIOR_LOW_W-1:0] low;
            logic        [2*PRIOR_HIGH_W-2:0] high_square;
            logic        [ 2*PRIOR_LOW_W-1:0] low_square;
            logic signed [ PRIOR_CROSS_W-1:0] product;
            logic        [           PED_W:0] charged;
            point = select_point[side][rank];
            magnitude = point[POINT_W-1] ? point[POINT_W-2:0] : ~point[POINT_W-2:0];
            error = select_error[side][rank];
            high = error[E_W-1:PRIOR_LOW_W];
            low = error[PRIOR_LOW_W-1:0];
            high_square = high * high;
            low_square = low * low;
            product = high * $signed({1'b0, low});
            charged = {1'b0, stage_parent[SELECT_STAGE][side].ped}
                + {1'b0, g_prior.select_table[point]};
            square_over[side][rank]   <= charged >= {1'b0, PED_MAX};
            square_halves[side][rank] <= {high_square, low_square};
            square_cross[side][rank]  <= product;
            square_base[side][rank]   <= PLACED_W'(charged[PED_W-1:0]) << select_shift;
            square_bias[side][rank]   <= select_bias[magnitude];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[SELECT_STAGE] && stage_first[SELECT_STAGE]) begin
        square_unit <= select_unit;
        square_down <= g_prior.select_down;
      end
    end

    // every exact total lies below 2^PRIOR_TOTAL_W, so the parts are added modulo that. The low
    // and high halves are added apart and the output stage adds the low half's carry, which halves
    // the carry chain of this stage
    always_ff @(posedge clk) begin
      if (stage_valid[SQUARE_STAGE]) begin
        for (int side = 0; side < 2; side++) begin
          for (int rank = 0; rank < CHILDREN; rank++) begin
            logic [PRIOR_TOTAL_W-1:0] halves;
            logic [PRIOR_TOTAL_W-1:0] middle;
            logic [PRIOR_TOTAL_W-1:0] bias;
            logic [PRIOR_TOTAL_W-1:0] base;
            logic [PRIOR_SUM_LOW_W+PRIOR_CARRY_W-1:0] low;
            halves = PRIOR_TOTAL_W'(square_halves[side][rank]);
            middle = PRIOR_TOTAL_W'(square_cross[side][rank]) << (PRIOR_LOW_W + 1);
            bias = PRIOR_TOTAL_W'(square_bias[side][rank]);
            base = PRIOR_TOTAL_W'(square_base[side][rank]);
            low = (PRIOR_SUM_LOW_W + PRIOR_CARRY_W)'(halves[PRIOR_SUM_LOW_W-1:0])
                + (PRIOR_SUM_LOW_W + PRIOR_CARRY_W)'(middle[PRIOR_SUM_LOW_W-1:0])
                + (PRIOR_SUM_LOW_W + PRIOR_CARRY_W)'(bias[PRIOR_SUM_LOW_W-1:0])
                + (PRIOR_SUM_LOW_W + PRIOR_CARRY_W)'(base[PRIOR_SUM_LOW_W-1:0]);
            sum_valid[side][rank] <= square_valid[side][rank];
            sum_point[side][rank] <= square_point[side][rank];
            sum_over[side][rank] <= square_over[side][rank];
            sum_low[side][rank] <= low[PRIOR_SUM_LOW_W-1:0];
            sum_carry[side][rank] <= low[PRIOR_SUM_LOW_W+:PRIOR_CARRY_W];
            sum_high[side][rank]  <= halves[PRIOR_TOTAL_W-1:PRIOR_SUM_LOW_W]
                + middle[PRIOR_TOTAL_W-1:PRIOR_SUM_LOW_W] + bias[PRIOR_TOTAL_W-1:PRIOR_SUM_LOW_W]
                + base[PRIOR_TOTAL_W-1:PRIOR_SUM_LOW_W];
          end
          sum_u_im[side] <= square_u_im[side];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[SQUARE_STAGE] && stage_first[SQUARE_STAGE]) begin
        sum_used <= square_used;
        sum_shift <= SHIFT_W'(PED_SHIFT) + SHIFT_W'(square_coarse) + SHIFT_W'(square_down)
            - SHIFT_W'(square_unit);
      end
    end

    // narrow flag of a prior job, level 2 only
    if (LEVEL == 2) begin : g_narrow
      logic select_narrow;
      logic square_narrow;
      logic sum_narrow;

      always_ff @(posedge clk) begin
        if (stage_valid[GRID_STAGE] && stage_first[GRID_STAGE]) begin
          select_narrow <= grid_prior_en && grid_narrow;
        end
        if (stage_valid[SELECT_STAGE] && stage_first[SELECT_STAGE]) begin
          square_narrow <= select_narrow;
        end
        if (stage_valid[SQUARE_STAGE] && stage_first[SQUARE_STAGE]) begin
          sum_narrow <= square_narrow;
        end
      end
    end

    for (genvar side = 0; side < 2; side++) begin : g_out
      parent_t                  parent;
      logic    [SLOT_IDX_W-1:0] slot;
      logic    [     PED_W-1:0] ped    [CHILDREN];
      logic    [  CHILDREN-1:0] kept;

      assign parent = stage_parent[SUM_STAGE][side];
      assign slot   = {stage_pair[SUM_STAGE], 1'(side)};

      for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_metric
        logic [PRIOR_TOTAL_W-1:0] total;
        logic [PRIOR_TOTAL_W-1:0] shifted;

        assign total = {
          sum_high[side][rank] + PRIOR_SUM_HIGH_W'(sum_carry[side][rank]), sum_low[side][rank]
        };
        assign shifted = total >> sum_shift;
        assign ped[rank] = (sum_over[side][rank] || (|shifted[PRIOR_TOTAL_W-1:PED_W])) ? PED_MAX
            : shifted[PED_W-1:0];
      end

      // a child is kept when fewer than 2 of its siblings come first by (invalid, PED, rank)
      if (LEVEL == 2) begin : g_keep
        logic [PED_W:0] key[CHILDREN];

        for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_key
          assign key[rank] = sum_valid[side][rank] ? {1'b0, ped[rank]} : {1'b1, PED_MAX};
        end

        for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_rank
          logic [CHILDREN-1:0] ahead;

          for (genvar other = 0; other < CHILDREN; other++) begin : g_other
            if (other < rank) begin : g_lower
              assign ahead[other] = key[other] <= key[rank];
            end else if (other > rank) begin : g_higher
              assign ahead[other] = key[other] < key[rank];
            end else begin : g_self
              assign ahead[other] = 1'b0;
            end
          end

          assign kept[rank] = !g_narrow.sum_narrow || ($countones(ahead) < CAP_NARROW);
        end
      end else begin : g_keep_all
        assign kept = '1;
      end

      for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_rank
        logic    [  SYMBOL_W-1:0] symbol;
        symbol_t [LAYERS_MAX-1:0] x;
        child_t                   child;

        assign symbol = {
          ~sum_point[side][rank][POINT_W-1], sum_point[side][rank][POINT_W-2:0], 1'b1
        };

        always_comb begin
          x = parent.x;
          if (REAL_AXIS) begin
            x[LAYER].re = symbol;
          end else begin
            x[LAYER].im = symbol;
          end
        end

        always_comb begin
          child.key.parent_slot = slot;
          child.key.child_rank  = RANK_W'(rank);
          if (!sum_used) begin
            child.key.invalid = parent.invalid || (rank != 0);
            child.key.ped     = child.key.invalid ? PED_MAX : parent.ped;
            child.x           = parent.x;
            child.u_im        = parent.u_im;
          end else begin
            child.key.invalid = !sum_valid[side][rank] || !kept[rank];
            child.key.ped     = child.key.invalid ? PED_MAX : ped[rank];
            child.x           = x;
            child.u_im        = sum_u_im[side];
          end
        end

        assign out_block[side*CHILDREN+rank] = child;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[OUT_STAGE-1]) begin
      out_held <= out_block;
    end
  end

  for (genvar column = 0; column < 2 * CHILDREN; column++) begin : g_widen
    assign pe_sort_block[column] = widen_child(out_held[column]);
  end

  assign pe_sort_valid = stage_valid[OUT_STAGE];
  assign pe_sort_first = stage_first[OUT_STAGE];
  assign pe_sort_last  = stage_last[OUT_STAGE];
  assign pe_sort_k     = stage_k[OUT_STAGE];

endmodule
