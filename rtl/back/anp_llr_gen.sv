module anp_llr_gen
  import anp_pkg::*;
#(
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              lane_llr_valid,
    input  logic                              lane_llr_first,
    input  logic                              lane_llr_last,
    input  final_t  [         1:0]            lane_llr_entry,
    input  lctx_t                             lane_llr_ctx,
    output logic                              llr_disp_valid,
    output result_t                           llr_disp_res,
    output logic    [OUT_BITS-1:0][LLR_W-1:0] llr_disp_llr,
    output logic                              llr_disp_code_pop,
    input  pcode_t                            disp_llr_code
);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  if (PRIOR_INPUT && !SOFT_OUTPUT) begin : g_prior_check
    $error("PRIOR_INPUT needs SOFT_OUTPUT");
  end

  localparam int unsigned LAYERS = LAYERS_MAX;
  localparam int unsigned COUNT_W = $clog2(LAYERS + 1);
  localparam int unsigned PERM_BITS = perm_width(LAYERS_MAX);
  localparam int unsigned CLIP_BITS = clip_count_width(LAYERS_MAX);
  localparam int unsigned LAYER_BITS = layer_bits(QAM1024);
  localparam int unsigned LAYER_SLOTS = (QAM256 || QAM1024) ? LAYER_BITS : LAYER_SLOTS_NO256;
  localparam int unsigned AXIS_BITS = LAYER_SLOTS / 2;
  localparam int unsigned AXIS_LABEL_W = LAYER_BITS / 2;
  localparam int unsigned SYM_BITS = QAM1024 ? SYM_W_MAX : SYM_W;
  localparam int unsigned MOD_BITS = QAM1024 ? MOD_CODE_W : MOD_W;
  localparam int unsigned LABEL_BITS = LAYERS * LAYER_SLOTS;
  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned SCALE_W = NSM_W + LLR_SCALE_W;

  // a prior build carries each bit's scaled difference with four fraction bits, which at
  // 12 bits still clips after the largest prior is taken off
  localparam int unsigned EXTR_W = 12;
  localparam int unsigned VALUE_W = PRIOR_INPUT ? EXTR_W : MAG_W;
  localparam int unsigned EXTRA_W = PRIOR_INPUT ? MAG_W + 1 : 0;

  // label bits by detection index, axis (0 real) and gray bit
  typedef logic [LAYERS-1:0][1:0][AXIS_BITS-1:0] label_t;

  typedef struct packed {
    label_t ml_label;
    logic [COUNT_W-1:0] layers;
    logic [LAYERS-1:0][MOD_BITS-1:0] modulation;
    logic [LAYERS-1:0][PERM_BITS-1:0] perm;
    logic bit_order;
    logic [JOB_ID_W-1:0] job_id;
    logic last;
    logic pad;
    logic ped_sat;
  } side_t;

  localparam int unsigned SIDE_W = $bits(side_t);
  localparam int unsigned SOFT_SIDE_W = SIDE_W + EXTRA_W;

  function automatic logic [SYM_W-2:0] fold(input logic [SYM_W-2:0] magnitude,
                                            input logic [SYM_W-2:0] threshold);
    fold = (magnitude > threshold) ? magnitude - threshold : threshold - magnitude;
  endfunction

  // modulation code of the build, the top bit only with 1024-QAM
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mod_e build_mod(input mod_e modulation);
    return mod_e'(MOD_CODE_W'(modulation[MOD_BITS-1:0]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // gray labels of one axis value, four bits, or five with 1024-QAM
  function automatic logic [AXIS_LABEL_W-1:0] axis_label(input logic signed [SYM_BITS-1:0] value,
                                                         input mod_e modulation);
    logic [SYM_BITS-2:0] magnitude_wide;
    logic [   SYM_W-2:0] magnitude;
    logic [   SYM_W-2:0] folded;
    magnitude_wide = value[SYM_BITS-1] ? (SYM_BITS - 1)'(-value) : value[SYM_BITS-2:0];
    magnitude = magnitude_wide[SYM_W-2:0];
    folded = magnitude;
    axis_label = '0;
    axis_label[0] = value[SYM_BITS-1];
    case (modulation)
      MOD_QAM16: begin
        axis_label[1] = magnitude > 4'd2;
      end
      MOD_QAM64: begin
        axis_label[1] = magnitude > 4'd4;
        folded = fold(magnitude, 4'd4);
        axis_label[2] = folded > 4'd2;
      end
      MOD_QAM256: begin
        if (QAM256) begin
          axis_label[1] = magnitude > 4'd8;
          folded = fold(magnitude, 4'd8);
          axis_label[2] = folded > 4'd4;
          folded = fold(folded, 4'd4);
          axis_label[3] = folded > 4'd2;
        end
      end
      MOD_QAM1024: begin
        if (QAM1024) begin
          axis_label[1] = magnitude_wide > (SYM_BITS - 1)'(16);
          // the magnitude is below 32, so its low four bits give |m - 16| directly or negated
          folded = axis_label[1] ? magnitude : (SYM_W - 1)'(-magnitude);
          axis_label[2] = folded > 4'd8;
          folded = fold(folded, 4'd8);
          axis_label[3] = folded > 4'd4;
          folded = fold(folded, 4'd4);
          axis_label[AXIS_LABEL_W-1] = folded > 4'd2;
        end
      end
      default: begin
      end
    endcase
  endfunction

  // the fourth label bit is dropped without 256-QAM, and symbols and bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic label_t vector_label(input sym_t [NUM_LAYERS_MAX-1:0] symbol,
                                          input mod_e [LAYERS-1:0] modulation);
    logic [AXIS_LABEL_W-1:0] re_label;
    logic [AXIS_LABEL_W-1:0] im_label;
    for (int index = 0; index < LAYERS; index++) begin
      re_label = axis_label(symbol[index].re[SYM_BITS-1:0], modulation[index]);
      im_label = axis_label(symbol[index].im[SYM_BITS-1:0], modulation[index]);
      vector_label[index][0] = re_label[AXIS_BITS-1:0];
      vector_label[index][1] = im_label[AXIS_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                 pair_first;
  label_t                               ml_entry_label;
  logic   [           1:0]              entry_valid;
  label_t                               ml_label;
  logic                                 pair_sat;
  logic                                 vector_sat;
  side_t                                pair_side;
  lctx_t                                ctx_held_q;
  label_t                               ml_label_q;
  logic                                 vector_sat_q;
  lctx_t                                vector_ctx;
  mod_e   [    LAYERS-1:0]              vector_modulation;

  logic                                 done_valid;
  side_t                                done_side;
  logic   [LABEL_BITS-1:0]              done_clipped;
  logic   [LABEL_BITS-1:0][VALUE_W-1:0] done_mag;
  logic                                 done_prior_en;
  logic   [     MAG_W-1:0]              done_clip;

  assign pair_first = lane_llr_valid && lane_llr_first;
  assign vector_ctx = lane_llr_first ? lane_llr_ctx : ctx_held_q;

  always_comb begin
    for (int index = 0; index < LAYERS; index++) begin
      vector_modulation[index] = build_mod(vector_ctx.modulation[index]);
    end
  end

  // the first entry of a list is the ml candidate
  assign ml_entry_label = vector_label(lane_llr_entry[0].x, vector_modulation);
  assign ml_label = lane_llr_first ? ml_entry_label : ml_label_q;
  assign entry_valid[0] = !lane_llr_entry[0].invalid;
  assign entry_valid[1] = !lane_llr_entry[1].invalid;

  assign pair_sat = (entry_valid[0] && (lane_llr_entry[0].ped == PED_MAX))
                 || (entry_valid[1] && (lane_llr_entry[1].ped == PED_MAX));
  assign vector_sat = pair_sat || (!lane_llr_first && vector_sat_q);

  // vector state held from the first pair
  always_ff @(posedge clk) begin
    if (pair_first) begin
      ctx_held_q <= lane_llr_ctx;
      ml_label_q <= ml_entry_label;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_sat_q <= 1'b0;
    end else if (lane_llr_valid) begin
      vector_sat_q <= vector_sat;
    end
  end

  always_comb begin
    pair_side           = '0;
    pair_side.ml_label  = ml_label;
    pair_side.layers    = COUNT_W'(vector_ctx.layers);
    pair_side.bit_order = vector_ctx.bit_order;
    pair_side.job_id    = vector_ctx.job_id;
    pair_side.last      = vector_ctx.last;
    pair_side.pad       = vector_ctx.pad;
    pair_side.ped_sat   = vector_sat;
    for (int index = 0; index < LAYERS; index++) begin
      pair_side.modulation[index] = vector_modulation[index][MOD_BITS-1:0];
      pair_side.perm[index]       = vector_ctx.perm[index][PERM_BITS-1:0];
    end
  end

  if (SOFT_OUTPUT) begin : g_soft
    label_t                                   second_label;
    logic   [      PED_W-1:0]                 ml_ped;
    logic   [      PED_W-1:0]                 ml_ped_q;
    logic   [            1:0][LABEL_BITS-1:0] entry_differ;
    logic   [            1:0][     PED_W-1:0] entry_delta;
    logic   [    SCALE_W-1:0]                 vector_scale;
    logic   [            1:0]                 entry_force;
    logic   [SOFT_SIDE_W-1:0]                 soft_side;
    logic   [SOFT_SIDE_W-1:0]                 soft_done_side;

    assign second_label = vector_label(lane_llr_entry[1].x, vector_modulation);
    assign ml_ped = lane_llr_first ? lane_llr_entry[0].ped : ml_ped_q;

    always_ff @(posedge clk) begin
      if (pair_first) begin
        ml_ped_q <= lane_llr_entry[0].ped;
      end
    end

    // counter-hypothesis candidates
    assign entry_differ[0] = (ml_entry_label ^ ml_label) & {LABEL_BITS{entry_valid[0]}};
    assign entry_differ[1] = (second_label ^ ml_label) & {LABEL_BITS{entry_valid[1]}};

    for (genvar entry = 0; entry < 2; entry++) begin : g_delta
      assign entry_delta[entry] = lane_llr_entry[entry].ped - ml_ped;
    end

    // noise scale, one product for every bit of the vector
    assign vector_scale = vector_ctx.ns_mant * vector_ctx.llr_scale;

    // a prior vector's counter-hypothesis at the saturated ped counts as missing
    if (PRIOR_INPUT) begin : g_side_prior
      for (genvar entry = 0; entry < 2; entry++) begin : g_force
        assign entry_force[entry] = vector_ctx.prior_en && (lane_llr_entry[entry].ped == PED_MAX);
      end

      assign soft_side     = {vector_ctx.prior_en, vector_ctx.llr_clip[MAG_W-1:0], pair_side};
      assign done_prior_en = soft_done_side[SOFT_SIDE_W-1];
      assign done_clip     = soft_done_side[SIDE_W+:MAG_W];
    end else begin : g_side_plain
      // only a prior build reads the flag
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_prior_en;
      assign unused_prior_en = vector_ctx.prior_en;
      /* verilator lint_on UNUSEDSIGNAL */

      assign entry_force     = '0;
      assign soft_side       = pair_side;
      assign done_prior_en   = 1'b0;
      assign done_clip       = '0;
    end

    assign done_side = soft_done_side[SIDE_W-1:0];

    anp_llr_soft #(
        .PRIOR_INPUT(PRIOR_INPUT),
        .MAG_W      (MAG_W),
        .VALUE_W    (VALUE_W),
        .SCALE_W    (SCALE_W),
        .SIDE_W     (SOFT_SIDE_W),
        .LABEL_BITS (LABEL_BITS)
    ) u_soft (
        .clk             (clk),
        .rst_n           (rst_n),
        .gen_soft_valid  (lane_llr_valid),
        .gen_soft_first  (lane_llr_first),
        .gen_soft_last   (lane_llr_last),
        .gen_soft_differ (entry_differ),
        .gen_soft_delta  (entry_delta),
        .gen_soft_force  (entry_force),
        .gen_soft_scale  (vector_scale),
        .gen_soft_exp    (vector_ctx.ns_exp),
        .gen_soft_clip   (vector_ctx.llr_clip[MAG_W-1:0]),
        .gen_soft_side   (soft_side),
        .soft_gen_valid  (done_valid),
        .soft_gen_side   (soft_done_side),
        .soft_gen_mag    (done_mag),
        .soft_gen_clipped(done_clipped)
    );
  end else begin : g_hard
    logic  done_valid_q;
    side_t done_side_q;

    // noise scale and clip feed only the soft path
    /* verilator lint_off UNUSEDSIGNAL */
    logic  unused_ctx;
    assign unused_ctx = ^{vector_ctx.ns_mant, vector_ctx.ns_exp, vector_ctx.llr_scale, vector_ctx.llr_clip,
                          vector_ctx.prior_en};
    /* verilator lint_on UNUSEDSIGNAL */

    // the hard path ends with the last pair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_valid_q <= 1'b0;
      end else begin
        done_valid_q <= lane_llr_valid && lane_llr_last;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_llr_valid && lane_llr_last) begin
        done_side_q <= pair_side;
      end
    end

    assign done_valid    = done_valid_q;
    assign done_side     = done_side_q;
    assign done_mag      = '0;
    assign done_clipped  = '0;
    assign done_prior_en = 1'b0;
    assign done_clip     = '0;
  end

  // slot mapping
  logic    [            LAYERS-1:0][     LAYERS-1:0]              layer_select;
  logic    [            LAYERS-1:0]                               layer_used;
  logic    [            LAYERS-1:0][   MOD_BITS-1:0]              layer_modulation;
  logic    [            LAYERS-1:0][LAYER_SLOTS-1:0]              layer_hard;
  logic    [            LAYERS-1:0][LAYER_SLOTS-1:0]              layer_clipped;
  logic    [            LAYERS-1:0][LAYER_SLOTS-1:0][VALUE_W-1:0] layer_mag;
  logic    [          OUT_BITS-1:0]                               slot_used;
  logic    [          OUT_BITS-1:0]                               slot_hard;
  logic    [          OUT_BITS-1:0]                               slot_clipped;
  logic    [          OUT_BITS-1:0][    VALUE_W-1:0]              slot_mag;
  logic    [$clog2(OUT_BITS+1)-1:0]                               slot_clip_count;
  result_t                                                        done_res;
  logic    [          OUT_BITS-1:0][      LLR_W-1:0]              done_llr;
  logic    [            LAYERS-1:0][LAYER_SLOTS-1:0]              index_clipped;
  logic    [            LAYERS-1:0][LAYER_SLOTS-1:0][VALUE_W-1:0] index_mag;

  assign index_clipped = done_clipped;
  assign index_mag     = done_mag;

  always_comb begin
    layer_select     = '0;
    layer_used       = '0;
    layer_modulation = '0;
    layer_hard       = '0;
    layer_clipped    = '0;
    layer_mag        = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int index = 0; index < LAYERS; index++) begin
        layer_select[layer][index] = (done_side.perm[index] == PERM_BITS'(layer))
                                  && (COUNT_W'(index) < done_side.layers);
        if (layer_select[layer][index]) begin
          layer_used[layer]       = 1'b1;
          layer_modulation[layer] = layer_modulation[layer] | done_side.modulation[index];
          layer_hard[layer]       = layer_hard[layer] | done_side.ml_label[index];
          layer_clipped[layer]    = layer_clipped[layer] | index_clipped[index];
          layer_mag[layer]        = layer_mag[layer] | index_mag[index];
        end
      end
    end
  end

  // bit order within a layer, slots past LAYER_SLOTS stay zero
  always_comb begin
    int unsigned axis_bits;
    int unsigned position;
    slot_used    = '0;
    slot_hard    = '0;
    slot_clipped = '0;
    slot_mag     = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      axis_bits = int'(layer_modulation[layer]) + 1;
      for (int bit_index = 0; bit_index < LAYER_SLOTS; bit_index++) begin
        if (done_side.bit_order) begin
          position = (bit_index < axis_bits) ? bit_index : AXIS_BITS + bit_index - axis_bits;
        end else begin
          position = AXIS_BITS * (bit_index % 2) + bit_index / 2;
        end
        position = position % LAYER_SLOTS;
        slot_used[LAYER_BITS*layer+bit_index] = layer_used[layer] && (bit_index < 2 * axis_bits);
        // pick the source bit by compare, not by index, so that no read can pass the layer end
        for (int unsigned source = 0; source < LAYER_SLOTS; source++) begin
          if (position == source) begin
            slot_hard[LAYER_BITS*layer+bit_index]    = layer_hard[layer][source];
            slot_clipped[LAYER_BITS*layer+bit_index] = layer_clipped[layer][source];
            slot_mag[LAYER_BITS*layer+bit_index]     = layer_mag[layer][source];
          end
        end
      end
    end
  end

  always_comb begin
    slot_clip_count = '0;
    for (int slot = 0; slot < OUT_BITS; slot++) begin
      slot_clip_count = slot_clip_count +
          ($clog2(OUT_BITS + 1))'(slot_used[slot] && slot_clipped[slot]);
    end
  end

  always_comb begin
    done_res        = '0;
    done_llr        = '0;
    done_res.job_id = done_side.job_id;
    done_res.last   = done_side.last;
    done_res.pad    = done_side.pad;
    if (!done_side.pad) begin
      done_res.hard[OUT_BITS-1:0] = slot_hard & slot_used;
      done_res.ped_sat = done_side.ped_sat;
      if (SOFT_OUTPUT) begin
        done_res.clip_count = CLIP_COUNT_W'(CLIP_BITS'(slot_clip_count));
        for (int slot = 0; slot < OUT_BITS; slot++) begin
          if (slot_used[slot]) begin
            done_llr[slot] = slot_hard[slot] ? -LLR_W'(slot_mag[slot]) : LLR_W'(slot_mag[slot]);
          end
        end
      end
    end
  end

  logic                              result_valid;
  result_t                           result_next;
  logic    [OUT_BITS-1:0][LLR_W-1:0] llr_next;

  if (PRIOR_INPUT) begin : g_extrinsic
    localparam int unsigned TERM_W = LLR_W + 1;
    localparam int unsigned DIFF_W = EXTR_W + 2;
    localparam int unsigned FULL_W = DIFF_W - 4;

    logic                                         stage_valid_q;
    result_t                                      stage_res_q;
    logic                                         stage_prior_en_q;
    logic    [             MAG_W-1:0]             stage_clip_q;
    logic    [          OUT_BITS-1:0]             stage_active_q;
    logic    [          OUT_BITS-1:0]             stage_missing_q;
    logic    [          OUT_BITS-1:0][EXTR_W-1:0] stage_value_q;
    logic    [          OUT_BITS-1:0]             extr_clipped;
    logic    [$clog2(OUT_BITS+1)-1:0]             extr_clip_count;

    // the vector's prior codes are read as its list ends and arrive with the stage below
    assign llr_disp_code_pop = done_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= done_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (done_valid) begin
        stage_res_q      <= done_res;
        stage_prior_en_q <= done_prior_en;
        stage_clip_q     <= done_clip;
        stage_active_q   <= slot_used & {OUT_BITS{!done_side.pad}};
        stage_missing_q  <= slot_clipped;
        stage_value_q    <= slot_mag;
      end
    end

    // prior taken off before rounding and clipping
    always_comb begin
      logic signed [TERM_W-1:0] term;
      logic signed [DIFF_W-1:0] difference;
      logic        [DIFF_W-1:0] magnitude;
      logic        [FULL_W-1:0] rounded;
      logic                     clipped;
      logic        [ MAG_W-1:0] llr_mag;
      logic                     negative;
      llr_next     = '0;
      extr_clipped = '0;
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        term = stage_prior_en_q ? TERM_W'($signed(disp_llr_code.code[slot][LLR_W-1:0])) : '0;
        if (stage_res_q.hard[slot]) begin
          term = -term;
        end
        difference = $signed({2'b00, stage_value_q[slot]}) - (DIFF_W'(term) <<< 4);
        magnitude  = difference[DIFF_W-1] ? -difference : difference;
        rounded    = FULL_W'((magnitude + DIFF_W'(8)) >> 4);
        clipped    = stage_missing_q[slot] || (rounded > FULL_W'(stage_clip_q));
        llr_mag    = clipped ? stage_clip_q : rounded[MAG_W-1:0];
        negative   = difference[DIFF_W-1] && !stage_missing_q[slot];
        if (stage_active_q[slot]) begin
          llr_next[slot] = (stage_res_q.hard[slot] ^ negative) ? -LLR_W'(llr_mag) : LLR_W'(llr_mag);
          extr_clipped[slot] = clipped;
        end
      end
    end

    always_comb begin
      extr_clip_count = '0;
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        extr_clip_count = extr_clip_count + ($clog2(OUT_BITS + 1))'(extr_clipped[slot]);
      end
    end

    always_comb begin
      result_next            = stage_res_q;
      result_next.clip_count = CLIP_COUNT_W'(CLIP_BITS'(extr_clip_count));
    end

    assign result_valid = stage_valid_q;

    // the stage above replaces the direct path
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_direct;
    assign unused_direct = ^{done_llr, done_res.clip_count};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_direct
    // codes are read only in a prior build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_code;
    assign unused_code       = ^{disp_llr_code, done_prior_en, done_clip};
    /* verilator lint_on UNUSEDSIGNAL */

    assign llr_disp_code_pop = 1'b0;
    assign result_valid      = done_valid;
    assign result_next       = done_res;
    assign llr_next          = done_llr;
  end

  // result register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_disp_valid <= 1'b0;
    end else begin
      llr_disp_valid <= result_valid;
    end
  end

  result_t result_q;

  always_ff @(posedge clk) begin
    if (result_valid) begin
      result_q <= result_next;
    end
  end

  // tie the clip count of a hard build, its bits past the build's width and the hard bits
  // past the build's slots, so that their flops drop out
  always_comb begin
    llr_disp_res = result_q;
    if (!SOFT_OUTPUT) begin
      llr_disp_res.clip_count = '0;
    end
    for (int position = CLIP_BITS; position < CLIP_COUNT_W; position++) begin
      llr_disp_res.clip_count[position] = 1'b0;
    end
    for (int slot = OUT_BITS; slot < NUM_BITS_MAX; slot++) begin
      llr_disp_res.hard[slot] = 1'b0;
    end
  end

  if (SOFT_OUTPUT) begin : g_llr
    logic [OUT_BITS-1:0][LLR_W-1:0] llr_q;

    always_ff @(posedge clk) begin
      if (result_valid) begin
        llr_q <= llr_next;
      end
    end

    assign llr_disp_llr = llr_q;
  end else begin : g_no_llr
    // llrs are worked out only in a soft build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_llr;
    assign unused_llr   = ^llr_next;
    /* verilator lint_on UNUSEDSIGNAL */

    assign llr_disp_llr = '0;
  end

endmodule
