module anp_search_lane
  import anp_pkg::*;
#(
    parameter int KMAX        = KMAX_DEF,
    parameter bit QAM256      = QAM256_DEF,
    parameter bit QAM1024     = QAM1024_DEF,
    parameter int LAYERS_MAX  = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          disp_lane_valid,
    // fields beyond the build's layers and widths are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  vec_t          disp_lane_vec,
    input  dprior_t       disp_lane_prior,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          lane_disp_ready,
    output logic          lane_disp_empty,
    output logic          lane_llr_valid,
    output logic          lane_llr_first,
    output logic          lane_llr_last,
    output final_t  [1:0] lane_llr_entry,
    output lctx_t         lane_llr_ctx
);

  // build check
  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_layers_max_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  localparam int LEVELS = levels(LAYERS_MAX);
  localparam int COUNT_W = 7;
  localparam int WAIT_W = K_W;
  localparam int SYMBOL_W = sym_width(QAM256, QAM1024);
  localparam int STORED_W = stored_surv_width(QAM256, QAM1024, LAYERS_MAX);
  localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX);
  localparam int U_WIDTH = u_width(QAM1024, LAYERS_MAX);
  localparam int MODULATION_W = QAM1024 ? MOD_CODE_W : MOD_W;
  localparam int PERM_WIDTH = perm_width(LAYERS_MAX);
  localparam int LAYER_COUNT_W = (LAYERS_MAX > NUM_LAYERS) ? LAYERS_W : LAYERS_W - 1;
  localparam int UNIT_DROP = QAM1024 ? 0 : PU_W;
  localparam int AXIS_BITS = QAM1024 ? AXIS_BITS_MAX : (QAM256 ? 4 : 3);

  // sorters hold survivors with the symbols of the build
  typedef struct packed {
    logic signed [SYMBOL_W-1:0] im;
    logic signed [SYMBOL_W-1:0] re;
  } symbol_t;

  typedef struct packed {
    skey_t key;
    symbol_t [LAYERS_MAX-1:0] x;
    logic signed [U_WIDTH-1:0] u_im;
  } stored_t;

  function automatic stored_t narrow_entry(input surv_t entry);
    narrow_entry.key = entry.key;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      narrow_entry.x[layer].re = SYMBOL_W'(entry.pay.x[layer].re);
      narrow_entry.x[layer].im = SYMBOL_W'(entry.pay.x[layer].im);
    end
    narrow_entry.u_im = entry.pay.u_im[U_WIDTH-1:0];
  endfunction

  function automatic surv_t widen_entry(input stored_t entry);
    widen_entry = '0;
    widen_entry.key = entry.key;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      widen_entry.pay.x[layer].re = SYM_W_MAX'(entry.x[layer].re);
      widen_entry.pay.x[layer].im = SYM_W_MAX'(entry.x[layer].im);
    end
    widen_entry.pay.u_im = U_W_MAX'(entry.u_im);
  endfunction

  // context record at the widths of the build, fields used first in the least significant bits
  typedef struct packed {
    logic signed [Z_WIDTH-1:0] im;
    logic signed [Z_WIDTH-1:0] re;
  } observation_t;

  typedef struct packed {
    logic [LAYER_COUNT_W-1:0] layers;
    logic [LAYERS_MAX-1:0][MODULATION_W-1:0] modulation;
    logic [LAYERS_MAX-1:0][PERM_WIDTH-1:0] perm;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [JOB_ID_W-1:0] job_id;
    logic last;
    logic pad;
  } llr_fields_t;

  typedef struct packed {
    logic [MODULATION_W-1:0] modulation;
    logic [R_W-1:0] r_diag;
    logic [BETA_W-1:0] beta;
    logic [RHO_W-1:0] rho;
  } layer_core_t;

  // the ped unit sits on top, so that a build without 1024-QAM drops it
  typedef struct packed {
    logic [PU_W-1:0] ped_unit;
    llr_fields_t lctx;
    logic [LAYER_COUNT_W-1:0] layers;
    logic narrow;
  } record_tail_t;

  // prior build: the priors of a layer after its core, the job's prior fields above the tail
  typedef bprior_t [AXIS_BITS-1:0] axis_prior_t;

  typedef struct packed {
    logic prior_en;
    logic [PD_W-1:0] ped_down;
  } prior_tail_t;

  localparam int OBSERVATION_W = $bits(observation_t);
  localparam int CORE_W = $bits(layer_core_t);
  localparam int TAIL_W = $bits(record_tail_t);
  localparam int LAYER_PRIOR_W = 2 * $bits(axis_prior_t);
  localparam int PRIOR_W = PRIOR_INPUT ? LAYER_PRIOR_W : 0;
  localparam int PRIOR_TAIL_W = $bits(prior_tail_t);

  // layer j holds its observation, then its j off-diagonal entries, then its core
  function automatic int row_width(input int layer);
    return OBSERVATION_W + layer * $bits(cplx16_t);
  endfunction

  function automatic int layer_offset(input int layer);
    layer_offset = 0;
    for (int earlier = 0; earlier < layer; earlier++) begin
      layer_offset += row_width(earlier) + CORE_W + PRIOR_W;
    end
  endfunction

  localparam int LAYER_BITS = layer_offset(LAYERS_MAX);
  localparam int RECORD_W = PRIOR_TAIL_W + TAIL_W + LAYER_BITS;
  localparam int KEPT_W = RECORD_W - (PRIOR_INPUT ? 0 : PRIOR_TAIL_W + UNIT_DROP);

  localparam int TAIL_TOP = RECORD_W - PRIOR_TAIL_W - 1;

  typedef logic [RECORD_W-1:0] record_t;

  // bits of the record used by earlier levels
  function automatic int record_offset(input int level);
    return layer_offset(level / 2) + ((level % 2 == 1) ? row_width(level / 2) : 0);
  endfunction

  // the longest level of the default build (element 9, sorter n + 4) holds eight vectors at two
  // cycles apart, and every boundary keeps at least that depth
  localparam int CONTEXT_DEPTH = 8;
  localparam int SORT_SPAN_MIN = 6;

  // the prior build's element takes one more cycle, and its sorter replaces the merge of 3 or 4
  // layers by the 2 stages of the rank sort
  localparam int PRIOR_ELEMENT_EXTRA = 1;
  localparam int RANK_SORT_SPAN = 5;

  function automatic int element_latency(input int level);
    int extra;
    extra = PRIOR_INPUT ? PRIOR_ELEMENT_EXTRA : 0;
    if (level % 2 == 1 || level < 2) begin
      return 6 + extra;
    end
    return ((level / 2 < NUM_LAYERS) ? 9 : 10) + extra;
  endfunction

  // records in flight over a level at one vector every 2 cycles, the push before the pop
  function automatic int context_depth(input int level);
    int depth;
    depth = (element_latency(level) + (PRIOR_INPUT ? RANK_SORT_SPAN : SORT_SPAN_MIN)) / 2 + 1;
    return (depth > CONTEXT_DEPTH) ? depth : CONTEXT_DEPTH;
  endfunction

  function automatic int prior_offset(input int layer);
    return layer_offset(layer) + row_width(layer) + CORE_W;
  endfunction

  function automatic observation_t narrow_z(input cplxz_t z);
    narrow_z.im = z.im[Z_WIDTH-1:0];
    narrow_z.re = z.re[Z_WIDTH-1:0];
  endfunction

  function automatic cplxz_t widen_z(input observation_t z);
    widen_z.im = Z_W_MAX'(z.im);
    widen_z.re = Z_W_MAX'(z.re);
  endfunction

  function automatic record_t build_record(input vec_t vec);
    record_t                                         record;
    record_tail_t                                    tail;
    layer_core_t                                     core;
    logic         [LAYERS_MAX-1:0][MODULATION_W-1:0] modulation;
    logic         [LAYERS_MAX-1:0][  PERM_WIDTH-1:0] perm;
    record = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      modulation[layer] = vec.ctx.modulation[layer][MODULATION_W-1:0];
      perm[layer] = vec.ctx.perm[layer][PERM_WIDTH-1:0];
    end
    tail.ped_unit = vec.ctx.ped_unit;
    tail.lctx = '{
        layers: vec.ctx.layers[LAYER_COUNT_W-1:0],
        modulation: modulation,
        perm: perm,
        llr_scale: vec.ctx.llr_scale,
        llr_clip: vec.ctx.llr_clip,
        bit_order: vec.ctx.bit_order,
        ns_mant: vec.ctx.ns_mant,
        ns_exp: vec.ctx.ns_exp,
        job_id: vec.ctx.job_id,
        last: vec.ctx.last,
        pad: vec.ctx.pad
    };
    tail.layers = vec.ctx.layers[LAYER_COUNT_W-1:0];
    tail.narrow = vec.ctx.narrow;
    record[TAIL_TOP-:TAIL_W] = tail;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      int offset;
      offset = layer_offset(layer);
      core = '{
          modulation: modulation[layer],
          r_diag: vec.ctx.r_diag[layer],
          beta: vec.ctx.beta[layer],
          rho: vec.ctx.rho[layer]
      };
      record[offset+:OBSERVATION_W] = narrow_z(vec.z[layer]);
      for (int column = 0; column < layer; column++) begin
        record[offset+OBSERVATION_W+column*$bits(cplx16_t)+:$bits(cplx16_t)] =
            vec.ctx.r_off[layer*(layer-1)/2+column];
      end
      record[offset+row_width(layer)+:CORE_W] = core;
    end
    return record;
  endfunction

  function automatic lctx_t widen_lctx(input llr_fields_t fields);
    lctx_t lctx;
    lctx = '0;
    lctx.layers = LAYERS_W'(fields.layers);
    lctx.llr_scale = fields.llr_scale;
    lctx.llr_clip = fields.llr_clip;
    lctx.bit_order = fields.bit_order;
    lctx.ns_mant = fields.ns_mant;
    lctx.ns_exp = fields.ns_exp;
    lctx.job_id = fields.job_id;
    lctx.last = fields.last;
    lctx.pad = fields.pad;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      lctx.modulation[layer] = mod_e'(fields.modulation[layer]);
      lctx.perm[layer] = PERM_W'(fields.perm[layer]);
    end
    return lctx;
  endfunction

  // the llr fields of the record pass the slice by
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_tail_t record_tail(input record_t record);
    return record[TAIL_TOP-:TAIL_W];
  endfunction

  function automatic lvl_ctx_t level_slice(input record_t record, input int layer);
    lvl_ctx_t     slice;
    layer_core_t  core;
    record_tail_t tail;
    int           offset;
    slice = '0;
    tail = record_tail(record);
    offset = layer_offset(layer);
    core = record[offset+row_width(layer)+:CORE_W];
    slice.z = widen_z(record[offset+:OBSERVATION_W]);
    for (int column = 0; column < layer; column++) begin
      slice.r_off[column] = record[offset+OBSERVATION_W+column*$bits(cplx16_t)+:$bits(cplx16_t)];
    end
    slice.used = LAYER_COUNT_W'(layer) < tail.layers;
    slice.modulation = mod_e'(core.modulation);
    slice.narrow = tail.narrow;
    slice.r_diag = core.r_diag;
    slice.beta = core.beta;
    slice.rho = core.rho;
    slice.ped_unit = tail.ped_unit;
    slice.coarse = (LAYERS_MAX > NUM_LAYERS) && (tail.layers > LAYER_COUNT_W'(NUM_LAYERS));
    return slice;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // acceptance
  logic               disp_lane_take;
  logic               accept_wait_en;
  logic [ WAIT_W-1:0] accept_wait_next;
  logic [ WAIT_W-1:0] accept_wait;
  logic [ WAIT_W-1:0] accept_pairs;
  logic [COUNT_W-1:0] accept_in_flight;
  logic [ KEPT_W-1:0] accept_record;
  logic               out_done;

  assign disp_lane_take = disp_lane_valid && lane_disp_ready;
  assign accept_pairs = (disp_lane_vec.ctx.k + K_W'(1)) >> 1;
  assign lane_disp_ready = (accept_wait == '0);
  assign lane_disp_empty = (accept_in_flight == '0);

  // take and count down are exclusive, a take needs a zero count
  assign accept_wait_en = disp_lane_take || (accept_wait != '0);
  assign accept_wait_next = disp_lane_take ?
      ((accept_pairs > WAIT_W'(2)) ? accept_pairs - WAIT_W'(1) : WAIT_W'(1)) :
      accept_wait - WAIT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_wait <= '0;
    end else if (accept_wait_en) begin
      accept_wait <= accept_wait_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_in_flight <= '0;
    end else if (disp_lane_take != out_done) begin
      accept_in_flight <= disp_lane_take ? accept_in_flight + COUNT_W'(1)
          : accept_in_flight - COUNT_W'(1);
    end
  end

  if (PRIOR_INPUT) begin : g_accept_prior
    record_t     record;
    prior_tail_t prior_tail;

    // bits of an axis beyond the build's labels are zero
    always_comb begin
      record = build_record(disp_lane_vec);
      prior_tail = '{prior_en: disp_lane_vec.ctx.prior_en, ped_down: disp_lane_vec.ctx.ped_down};
      record[RECORD_W-1-:PRIOR_TAIL_W] = prior_tail;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        for (int axis = 0; axis < 2; axis++) begin
          record[prior_offset(layer)+axis*$bits(axis_prior_t)+:$bits(axis_prior_t)] =
              disp_lane_prior.axis[layer][axis].bits[AXIS_BITS-1:0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (disp_lane_take) begin
        accept_record <= KEPT_W'(record);
      end
    end
  end else begin : g_accept
    always_ff @(posedge clk) begin
      if (disp_lane_take) begin
        accept_record <= KEPT_W'(build_record(disp_lane_vec));
      end
    end
  end

  // level-0 list, the root then invalid parents
  localparam surv_t ROOT = '{
      key: '{invalid: 1'b0, ped: '0, parent_slot: '0, child_rank: '0},
      pay: '0
  };

  logic              root_valid;
  logic              root_first;
  logic              root_last;
  logic [   K_W-1:0] root_k;
  logic [WAIT_W-1:0] root_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid <= 1'b0;
      root_first <= 1'b0;
      root_last  <= 1'b0;
      root_left  <= '0;
    end else if (disp_lane_take) begin
      root_valid <= 1'b1;
      root_first <= 1'b1;
      root_last  <= accept_pairs == WAIT_W'(1);
      root_left  <= accept_pairs - WAIT_W'(1);
    end else begin
      root_valid <= root_left != '0;
      root_first <= 1'b0;
      root_last  <= root_left == WAIT_W'(1);
      root_left  <= (root_left != '0) ? root_left - WAIT_W'(1) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_lane_take) begin
      root_k <= disp_lane_vec.ctx.k;
    end
  end

  // parents entering each level, and the remaining context beside them
  logic               level_valid        [LEVELS+1];
  logic               level_first        [LEVELS+1];
  logic               level_last         [LEVELS+1];
  logic    [ K_W-1:0] level_k            [LEVELS+1];
  surv_t   [     1:0] level_parent       [LEVELS+1];
  record_t            level_record       [LEVELS+1];
  logic               level_start        [LEVELS+1];
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [LEVELS:1] boundary_overflow;
  logic    [LEVELS:1] boundary_underflow;
  /* verilator lint_on UNUSEDSIGNAL */

  assign level_valid[0]     = root_valid;
  assign level_first[0]     = root_first;
  assign level_last[0]      = root_last;
  assign level_k[0]         = root_k;
  assign level_parent[0][0] = root_first ? ROOT : '1;
  assign level_parent[0][1] = '1;
  assign level_record[0]    = RECORD_W'(accept_record);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_start
    assign level_start[level] = level_valid[level] && level_first[level];
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_boundary
    localparam int OFFSET = record_offset(level);
    localparam int WIDTH = KEPT_W - OFFSET;
    localparam int DEPTH = context_depth(level - 1);
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

    logic [      WIDTH-1:0] pop_data;
    // the count is left to the checker of the FIFO
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COUNT_WIDTH-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   push_ready;
    logic                   pop_valid;

    anp_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_context_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(level_start[level-1]),
        .push_ready(push_ready),
        .push_data (level_record[level-1][KEPT_W-1:OFFSET]),
        .pop_valid (pop_valid),
        .pop_ready (level_start[level]),
        .pop_data  (pop_data),
        .count     (count)
    );

    assign level_record[level] = RECORD_W'({pop_data, {OFFSET{1'b0}}});
    assign boundary_overflow[level] = level_start[level-1] && !push_ready;
    assign boundary_underflow[level] = level_start[level] && !pop_valid;
  end

  // element and sorter of each level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int CHILDREN = (level < 2) ? CAP_TOP : CAP_LOW;

    logic                         pe_sort_valid;
    logic                         pe_sort_first;
    logic                         pe_sort_last;
    logic        [       K_W-1:0] pe_sort_k;
    surv_t       [2*CHILDREN-1:0] pe_sort_block;
    stored_t     [2*CHILDREN-1:0] pe_sort_stored;
    stored_t     [           1:0] sort_lane_stored;
    lvl_ctx_t                     lane_pe_ctx;
    lvl_parent_t [           1:0] lane_pe_parent;

    if (PRIOR_INPUT) begin : g_slice_prior
      localparam int LAYER = level / 2;
      prior_tail_t prior_tail;
      axis_prior_t [1:0] layer_prior;

      assign prior_tail  = level_record[level][RECORD_W-1-:PRIOR_TAIL_W];
      assign layer_prior = level_record[level][prior_offset(LAYER)+:LAYER_PRIOR_W];

      always_comb begin
        lane_pe_ctx = level_slice(level_record[level], LAYER);
        lane_pe_ctx.prior_en = prior_tail.prior_en;
        lane_pe_ctx.ped_down = prior_tail.ped_down;
        for (int axis = 0; axis < 2; axis++) begin
          lane_pe_ctx.prior[axis] = '0;
          lane_pe_ctx.prior[axis].bits[AXIS_BITS-1:0] = layer_prior[axis];
        end
      end
    end else begin : g_slice
      assign lane_pe_ctx = level_slice(level_record[level], level / 2);
    end

    for (genvar side = 0; side < 2; side++) begin : g_parent
      assign lane_pe_parent[side] = '{
              invalid: level_parent[level][side].key.invalid,
              ped: level_parent[level][side].key.ped,
              pay: level_parent[level][side].pay
          };
    end

    anp_level_pe #(
        .LEVEL      (level),
        .CHILDREN   (CHILDREN),
        .QAM256     (QAM256),
        .QAM1024    (QAM1024),
        .LAYERS_MAX (LAYERS_MAX),
        .PRIOR_INPUT(PRIOR_INPUT)
    ) u_level_pe (
        .clk           (clk),
        .rst_n         (rst_n),
        .lane_pe_valid (level_valid[level]),
        .lane_pe_first (level_first[level]),
        .lane_pe_last  (level_last[level]),
        .lane_pe_k     (level_k[level]),
        .lane_pe_ctx   (lane_pe_ctx),
        .lane_pe_parent(lane_pe_parent),
        .pe_sort_valid (pe_sort_valid),
        .pe_sort_first (pe_sort_first),
        .pe_sort_last  (pe_sort_last),
        .pe_sort_k     (pe_sort_k),
        .pe_sort_block (pe_sort_block)
    );

    for (genvar column = 0; column < 2 * CHILDREN; column++) begin : g_narrow
      assign pe_sort_stored[column] = narrow_entry(pe_sort_block[column]);
    end

    // k rides in the sorter's user field
    anp_survivor_sorter #(
        .CHILDREN   (CHILDREN),
        .KMAX       (KMAX),
        .K_W        (K_W),
        .KEY_W      (SKEY_W),
        .ENTRY_W    (STORED_W),
        .USER_W     (K_W),
        .PRIOR_INPUT(PRIOR_INPUT)
    ) u_survivor_sorter (
        .clk           (clk),
        .rst_n         (rst_n),
        .pe_sort_valid (pe_sort_valid),
        .pe_sort_first (pe_sort_first),
        .pe_sort_last  (pe_sort_last),
        .pe_sort_k     (pe_sort_k),
        .pe_sort_user  (pe_sort_k),
        .pe_sort_block (pe_sort_stored),
        .sort_out_valid(level_valid[level+1]),
        .sort_out_first(level_first[level+1]),
        .sort_out_last (level_last[level+1]),
        .sort_out_user (level_k[level+1]),
        .sort_out_entry(sort_lane_stored)
    );

    assign level_parent[level+1][0] = widen_entry(sort_lane_stored[0]);
    assign level_parent[level+1][1] = widen_entry(sort_lane_stored[1]);
  end

  // final list
  assign out_done       = level_valid[LEVELS] && level_last[LEVELS];
  assign lane_llr_valid = level_valid[LEVELS];
  assign lane_llr_first = level_first[LEVELS];
  assign lane_llr_last  = level_last[LEVELS];
  if (PRIOR_INPUT) begin : g_llr_prior
    logic prior_en;

    // prior_en is the top bit of the record
    assign prior_en = level_record[LEVELS][RECORD_W-1];

    always_comb begin
      lane_llr_ctx = widen_lctx(record_tail(level_record[LEVELS]).lctx);
      lane_llr_ctx.prior_en = prior_en;
    end
  end else begin : g_llr
    assign lane_llr_ctx = widen_lctx(record_tail(level_record[LEVELS]).lctx);
  end

  for (genvar side = 0; side < 2; side++) begin : g_final
    assign lane_llr_entry[side] = '{
            invalid: level_parent[LEVELS][side].key.invalid,
            ped: level_parent[LEVELS][side].key.ped,
            x: level_parent[LEVELS][side].pay.x
        };
  end

endmodule
