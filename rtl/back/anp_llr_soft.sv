module anp_llr_soft
  import anp_pkg::*;
#(
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter int unsigned MAG_W = LLR_W_DEF - 1,
    parameter int unsigned VALUE_W = MAG_W,
    parameter int unsigned SCALE_W = NSM_W + LLR_SCALE_W,
    parameter int unsigned SIDE_W = 1,
    parameter int unsigned LABEL_BITS = NUM_BITS
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  gen_soft_valid,
    input  logic                                  gen_soft_first,
    input  logic                                  gen_soft_last,
    input  logic [           1:0][LABEL_BITS-1:0] gen_soft_differ,
    input  logic [           1:0][     PED_W-1:0] gen_soft_delta,
    input  logic [           1:0]                 gen_soft_force,
    input  logic [   SCALE_W-1:0]                 gen_soft_scale,
    input  logic [     NSE_W-1:0]                 gen_soft_exp,
    input  logic [     MAG_W-1:0]                 gen_soft_clip,
    input  logic [    SIDE_W-1:0]                 gen_soft_side,
    output logic                                  soft_gen_valid,
    output logic [    SIDE_W-1:0]                 soft_gen_side,
    output logic [LABEL_BITS-1:0][   VALUE_W-1:0] soft_gen_mag,
    output logic [LABEL_BITS-1:0]                 soft_gen_clipped
);

  localparam int unsigned PRODUCT_W = PED_W + SCALE_W;
  localparam int unsigned SHIFT_W = NSE_W + 1;
  // a prior build keeps four fraction bits for the extrinsic rule, the default build one
  localparam int unsigned ROUND_W = PRIOR_INPUT ? VALUE_W : 8;
  localparam int unsigned ROUND_SHIFT = PRIOR_INPUT ? 0 : 3;

  // stage 1, differences and scale
  logic                                  pair_valid_s1;
  logic                                  pair_first_s1;
  logic                                  pair_last_s1;
  logic [           1:0][LABEL_BITS-1:0] differ_s1;
  logic [           1:0][     PED_W-1:0] delta_s1;
  logic [   SCALE_W-1:0]                 scale_s1;
  logic [     NSE_W-1:0]                 exp_s1;
  logic [     MAG_W-1:0]                 clip_s1;
  logic [    SIDE_W-1:0]                 side_s1;

  // stage 2, products
  logic                                  pair_valid_s2;
  logic                                  pair_first_s2;
  logic                                  pair_last_s2;
  logic [           1:0][LABEL_BITS-1:0] differ_s2;
  logic [           1:0][ PRODUCT_W-1:0] product_s2;
  logic [     NSE_W-1:0]                 exp_s2;
  logic [     MAG_W-1:0]                 clip_s2;
  logic [    SIDE_W-1:0]                 side_s2;

  // stage 3, shifted products
  logic                                  pair_valid_s3;
  logic                                  pair_first_s3;
  logic                                  pair_last_s3;
  logic [           1:0][LABEL_BITS-1:0] differ_s3;
  logic [           1:0][   ROUND_W-1:0] shifted_s3;
  logic [           1:0]                 overflow_s3;
  logic [     MAG_W-1:0]                 clip_s3;
  logic [    SIDE_W-1:0]                 side_s3;

  // per-bit search state
  logic [LABEL_BITS-1:0]                 found_q;
  logic [LABEL_BITS-1:0]                 clipped_q;
  logic [LABEL_BITS-1:0][   VALUE_W-1:0] mag_q;
  logic                                  done_valid_q;
  logic [    SIDE_W-1:0]                 done_side_q;

  // control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s1 <= 1'b0;
      pair_first_s1 <= 1'b0;
      pair_last_s1  <= 1'b0;
      pair_valid_s2 <= 1'b0;
      pair_first_s2 <= 1'b0;
      pair_last_s2  <= 1'b0;
      pair_valid_s3 <= 1'b0;
      pair_first_s3 <= 1'b0;
      pair_last_s3  <= 1'b0;
      done_valid_q  <= 1'b0;
    end else begin
      pair_valid_s1 <= gen_soft_valid;
      pair_first_s1 <= gen_soft_valid && gen_soft_first;
      pair_last_s1  <= gen_soft_valid && gen_soft_last;
      pair_valid_s2 <= pair_valid_s1;
      pair_first_s2 <= pair_first_s1;
      pair_last_s2  <= pair_last_s1;
      pair_valid_s3 <= pair_valid_s2;
      pair_first_s3 <= pair_first_s2;
      pair_last_s3  <= pair_last_s2;
      done_valid_q  <= pair_last_s3;
    end
  end

  // stage 1
  always_ff @(posedge clk) begin
    if (gen_soft_valid) begin
      differ_s1 <= gen_soft_differ;
      delta_s1  <= gen_soft_delta;
      scale_s1  <= gen_soft_scale;
      exp_s1    <= gen_soft_exp;
      clip_s1   <= gen_soft_clip;
      side_s1   <= gen_soft_side;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (pair_valid_s1) begin
      differ_s2     <= differ_s1;
      product_s2[0] <= delta_s1[0] * scale_s1;
      product_s2[1] <= delta_s1[1] * scale_s1;
      exp_s2        <= exp_s1;
      clip_s2       <= clip_s1;
      side_s2       <= side_s1;
    end
  end

  // stage 3, keeps one rounding bit below the magnitude
  logic [SHIFT_W-1:0] shift_s2;
  logic [1:0][PRODUCT_W-1:0] shifted_s2;

  assign shift_s2 = SHIFT_W'(exp_s2) + SHIFT_W'(ROUND_SHIFT);

  for (genvar entry = 0; entry < 2; entry++) begin : g_shift
    assign shifted_s2[entry] = product_s2[entry] >> shift_s2;
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s2) begin
      differ_s3      <= differ_s2;
      shifted_s3[0]  <= shifted_s2[0][ROUND_W-1:0];
      shifted_s3[1]  <= shifted_s2[1][ROUND_W-1:0];
      overflow_s3[0] <= |shifted_s2[0][PRODUCT_W-1:ROUND_W];
      overflow_s3[1] <= |shifted_s2[1][PRODUCT_W-1:ROUND_W];
      clip_s3        <= clip_s2;
      side_s3        <= side_s2;
    end
  end

  // rounding and clipping
  logic [1:0]              entry_clipped_s3;
  logic [1:0][VALUE_W-1:0] entry_mag_s3;

  if (!PRIOR_INPUT) begin : g_plain
    logic [1:0][ROUND_W-1:0] rounded_s3;

    // only a prior build flags entries
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_force;
    assign unused_force = ^gen_soft_force;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar entry = 0; entry < 2; entry++) begin : g_round
      assign rounded_s3[entry] = ROUND_W'(({1'b0, shifted_s3[entry]} + 1'b1) >> 1);
      assign entry_clipped_s3[entry] = overflow_s3[entry] || (rounded_s3[entry] > ROUND_W'(clip_s3));
      assign entry_mag_s3[entry] = entry_clipped_s3[entry] ? clip_s3 : rounded_s3[entry][MAG_W-1:0];
    end
  end else begin : g_prior
    logic [1:0] force_s1;
    logic [1:0] force_s2;
    logic [1:0] force_s3;

    // an entry at the saturated ped is flagged and travels with its difference
    always_ff @(posedge clk) begin
      if (gen_soft_valid) begin
        force_s1 <= gen_soft_force;
      end
      if (pair_valid_s1) begin
        force_s2 <= force_s1;
      end
      if (pair_valid_s2) begin
        force_s3 <= force_s2;
      end
    end

    // the value saturates, which the later clip absorbs
    for (genvar entry = 0; entry < 2; entry++) begin : g_value
      assign entry_clipped_s3[entry] = force_s3[entry];
      assign entry_mag_s3[entry] = overflow_s3[entry] ? '1 : shifted_s3[entry];
    end
  end

  // first differing entry per bit
  logic [LABEL_BITS-1:0]              found_base;
  logic [LABEL_BITS-1:0]              clipped_base;
  logic [LABEL_BITS-1:0][VALUE_W-1:0] mag_base;
  logic [LABEL_BITS-1:0]              found_next;
  logic [LABEL_BITS-1:0]              clipped_next;
  logic [LABEL_BITS-1:0][VALUE_W-1:0] mag_next;

  // a bit without a counter-hypothesis reads as clipped at the clip value
  assign found_base   = pair_first_s3 ? '0 : found_q;
  assign clipped_base = pair_first_s3 ? '1 : clipped_q;
  assign mag_base     = pair_first_s3 ? {LABEL_BITS{VALUE_W'(clip_s3)}} : mag_q;

  always_comb begin
    found_next   = found_base | differ_s3[0] | differ_s3[1];
    clipped_next = clipped_base;
    mag_next     = mag_base;
    for (int position = 0; position < LABEL_BITS; position++) begin
      if (!found_base[position]) begin
        if (differ_s3[0][position]) begin
          clipped_next[position] = entry_clipped_s3[0];
          mag_next[position]     = entry_mag_s3[0];
        end else if (differ_s3[1][position]) begin
          clipped_next[position] = entry_clipped_s3[1];
          mag_next[position]     = entry_mag_s3[1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= '0;
    end else if (pair_valid_s3) begin
      found_q <= found_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s3) begin
      clipped_q <= clipped_next;
      mag_q     <= mag_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_last_s3) begin
      done_side_q <= side_s3;
    end
  end

  assign soft_gen_valid   = done_valid_q;
  assign soft_gen_side    = done_side_q;
  assign soft_gen_mag     = mag_q;
  assign soft_gen_clipped = clipped_q;

endmodule
