module anp_rotate
  import anp_pkg::*;
#(
    parameter  int NUM_LANES    = NUM_LANES_DEF,
    parameter  bit QAM1024      = QAM1024_DEF,
    parameter  int LAYERS_MAX   = LAYERS_MAX_DEF,
    parameter  bit PRIOR_INPUT  = PRIOR_INPUT_DEF,
    parameter  int LLR_W        = LLR_W_DEF,
    localparam int PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [ SAMP_DATA_W-1:0]               s_samp_tdata,
    input  logic        [ SAMP_USER_W-1:0]               s_samp_tuser,
    input  logic                                         s_samp_tlast,
    input  logic                                         s_samp_tvalid,
    output logic                                         s_samp_tready,
    // a second beat waits in the stage, read only with priors
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                         samp_rot_behind,
    /* verilator lint_on UNUSEDSIGNAL */
    // a build without priors leaves the prior stream unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [PRIOR_DATA_W-1:0]               s_prior_tdata,
    input  logic        [ SAMP_USER_W-1:0]               s_prior_tuser,
    input  logic                                         s_prior_tlast,
    input  logic                                         s_prior_tvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         s_prior_tready,
    input  logic                                         regs_rot_enable,
    output logic                                         rot_samp_enable,
    output logic                                         rot_prior_enable,
    output logic                                         rot_regs_frame_err,
    output logic                                         rot_regs_job_skip,
    output logic                                         rot_regs_prior_err,
    input  bank_state_e [   NUM_BANKS-1:0]               store_bank_state,
    input  desc_t       [   NUM_BANKS-1:0]               store_bank_desc,
    input  logic        [   NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count,
    output logic                                         rot_store_start,
    output logic                                         rot_store_start_bank,
    output logic                                         rot_store_free,
    output logic                                         rot_store_free_bank,
    output logic                                         rot_store_rd_valid,
    output logic                                         rot_store_rd_bank,
    output logic        [     GROUP_W-1:0]               rot_store_rd_group,
    input  grp_entry_t                                   store_rot_rd_entry,
    output logic                                         rot_disp_valid,
    input  logic                                         disp_rot_ready,
    output vec_t                                         rot_disp_vec,
    output dprior_t                                      rot_disp_prior,
    output pcode_t                                       rot_disp_code
);

  localparam int FIFO_DEPTH = 6;
  localparam int SLOW_K = 12;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int AHEAD_W = $clog2(FIFO_DEPTH + 4);
  localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX);
  localparam int OFFDIAG = offdiag_count(LAYERS_MAX);
  localparam int PERM_WIDTH = perm_width(LAYERS_MAX);
  localparam int LAYERS_WIDTH = $clog2(LAYERS_MAX + 1);

  // step indices are cut to the build's layers, so that no read can pass the last step even
  // for a layer count that a commit would refuse
  localparam int STEP_W = $clog2(LAYERS_MAX);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_build_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  // vector context at the build's size, as it waits for its products
  typedef struct packed {
    logic [K_W-1:0] k;
    logic [LAYERS_WIDTH-1:0] layers;
    mod_e [LAYERS_MAX-1:0] modulation;
    logic [LAYERS_MAX-1:0][PERM_WIDTH-1:0] perm;
    logic narrow;
    logic [LAYERS_MAX-1:0][R_W-1:0] r_diag;
    cplx16_t [OFFDIAG-1:0] r_off;
    logic [LAYERS_MAX-1:0][BETA_W-1:0] beta;
    logic [LAYERS_MAX-1:0][RHO_W-1:0] rho;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [PU_W-1:0] ped_unit;
    logic [JOB_ID_W-1:0] job_id;
    logic last;
    logic pad;
  } rot_ctx_t;

  typedef struct packed {
    logic bank;
    rot_ctx_t ctx;
  } ctx_entry_t;

  typedef logic [LAYERS_MAX-1:0][1:0][Z_WIDTH-1:0] z_vec_t;

  typedef struct packed {
    logic [LAYERS_WIDTH-1:0] layers;
    mod_e [LAYERS_MAX-1:0] modulation;
    logic [K_W-1:0] k;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [LLR_CLIP_W-1:0] llr_clip;
    logic bit_order;
    logic [JOB_ID_W-1:0] job_id;
  } job_fields_t;

  // slot order against the next bank
  logic [SLOT_W-1:0] beat_slot;
  desc_t next_desc;
  logic next_ready;
  logic [SLOT_W-1:0] slot_behind;
  logic [SLOT_W-1:0] slot_ahead;
  logic slot_older;
  logic slot_newer;
  logic slot_equal;
  logic job_slot_match;

  // job state
  logic job_open_q;
  logic job_bank_q;
  logic next_bank_q;
  desc_t job_desc_q;
  logic [GCOUNT_W-1:0] job_count_q;
  logic [SUBC_W-1:0] last_subcarrier_q;
  logic [SYMB_W-1:0] last_symbol_q;
  logic [SUBC_W-1:0] subcarrier_q;
  logic [GSIZE_W-1:0] group_offset_q;
  logic [GCOUNT_W-1:0] group_q;
  logic [SYMB_W-1:0] symbol_q;

  // per-cycle decisions
  logic active;
  logic [COUNT_W-1:0] ctx_count;
  logic issue_ok;
  logic beat_fire;
  logic issue_re;
  logic pad_issue;
  logic issue;
  logic drop_beat;
  logic job_start;
  logic skip;
  logic last_by_count;
  logic re_last;
  logic job_end;
  logic zero_group;
  logic frame_err;
  logic pop;
  logic free_last;
  logic job_open_next;
  logic head_wait;
  logic start_one_re;
  logic head_last;
  logic head_unplaced;
  logic head_ends;
  logic behind_moves;
  logic job_open_after;
  logic bank_after;
  logic ready_after;
  logic [K_W-1:0] k_after;
  logic [AHEAD_W-1:0] queue_ahead;
  logic symbol_end;
  logic group_end;
  logic count_restart;
  logic subcarrier_en;
  logic group_en;
  logic symbol_en;

  // first pipeline stage
  logic fetch_q;
  logic issued_q;
  logic second_q;
  cplx16_t [NUM_ANT-1:0] y_s1;
  logic zero_s1;
  logic last_s1;
  logic pad_s1;
  logic bank_s1;
  job_fields_t job_s1;
  // the entry's prior fields are read only in a build with priors
  /* verilator lint_off UNUSEDSIGNAL */
  grp_entry_t entry_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  rot_ctx_t ctx_s1;
  ctx_entry_t ctx_push;

  // datapath
  logic mult_valid;
  cplx16_t [LAYERS_MAX/2-1:0][NUM_ANT-1:0] mult_qh;
  logic mult_rot_valid;
  z_vec_t mult_rot_z;

  // output queues
  logic z_pop_valid;
  ctx_entry_t ctx_pop;
  z_vec_t z_pop;

  // prior side, tied to zero in a build without priors, where only the checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic prior_live;
  logic prior_drop_run;
  logic prior_older;
  logic prior_newer;
  logic prior_match;
  logic prior_busy;
  logic prior_wait;
  logic prior_take;
  logic prior_early;
  logic prior_unended;
  logic prior_cut_q;
  logic prior_drop_q;
  logic prior_s1;
  logic prior_pop_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pop_prior_en;
  logic [PD_W-1:0] pop_ped_down;

  // the issue credit keeps both queues from filling, and they pop together
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctx_push_ready;
  logic z_push_ready;
  logic ctx_pop_valid;
  logic [COUNT_W-1:0] z_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] queue_limit;

  function automatic grp_entry_t zero_entry();
    grp_entry_t entry;
    entry = '0;
    for (int step = 0; step < LAYERS_MAX; step++) begin
      entry.perm[step] = PERM_W'(step);
    end
    return entry;
  endfunction

  // label bits per axis
  function automatic logic [2:0] axis_bits(input mod_e modulation);
    case (modulation)
      MOD_QPSK:    axis_bits = 3'd1;
      MOD_QAM16:   axis_bits = 3'd2;
      MOD_QAM64:   axis_bits = 3'd3;
      MOD_QAM1024: axis_bits = 3'd5;
      default:     axis_bits = 3'd4;
    endcase
  endfunction

  // twice the complex points of a constellation
  function automatic logic [9:0] narrow_limit(input mod_e modulation);
    case (modulation)
      MOD_QPSK:  narrow_limit = 10'd8;
      MOD_QAM16: narrow_limit = 10'd32;
      MOD_QAM64: narrow_limit = 10'd128;
      default:   narrow_limit = 10'd512;
    endcase
  endfunction

  // modulation code as the build reads it, the top bit only with 1024-QAM
  function automatic mod_e build_modulation(input mod_e modulation);
    logic [MOD_CODE_W-1:0] code;
    code = modulation;
    if (!QAM1024) begin
      code[MOD_CODE_W-1:MOD_W] = '0;
    end
    return mod_e'(code);
  endfunction

  // the shared context, fields past the build at zero
  function automatic vctx_t build_ctx(input rot_ctx_t ctx);
    vctx_t result;
    result = '0;
    result.k = ctx.k;
    result.layers = LAYERS_W'(ctx.layers);
    for (int index = 0; index < LAYERS_MAX; index++) begin
      result.modulation[index] = build_modulation(ctx.modulation[index]);
      result.perm[index] = PERM_W'(ctx.perm[index]);
      result.r_diag[index] = ctx.r_diag[index];
      result.beta[index] = ctx.beta[index];
      result.rho[index] = ctx.rho[index];
    end
    for (int index = 0; index < OFFDIAG; index++) begin
      result.r_off[index] = ctx.r_off[index];
    end
    result.narrow = ctx.narrow;
    result.llr_scale = ctx.llr_scale;
    result.llr_clip = ctx.llr_clip;
    result.bit_order = ctx.bit_order;
    result.ns_mant = ctx.ns_mant;
    result.ns_exp = ctx.ns_exp;
    result.ped_unit = (QAM1024 || PRIOR_INPUT) ? ctx.ped_unit : '0;
    result.job_id = ctx.job_id;
    result.last = ctx.last;
    result.pad = ctx.pad;
    return result;
  endfunction

  assign beat_slot = s_samp_tuser;
  assign next_desc = store_bank_desc[next_bank_q];
  assign next_ready = (store_bank_state[next_bank_q] == BANK_READY);
  assign slot_behind = next_desc.slot - beat_slot;
  assign slot_ahead = beat_slot - next_desc.slot;
  assign slot_older = (slot_behind != '0) && !slot_behind[SLOT_W-1];
  assign slot_newer = (slot_ahead != '0) && (slot_ahead <= SLOT_W'(1 << (SLOT_W - 1)));
  assign slot_equal = (slot_ahead == '0);
  assign job_slot_match = (beat_slot == job_desc_q.slot);

  // one issue every two cycles, none while an entry is fetched, and only with room for the result
  assign issue_ok = !issued_q && !fetch_q && (ctx_count < COUNT_W'(FIFO_DEPTH));
  assign active = regs_rot_enable && s_samp_tvalid;

  always_comb begin
    s_samp_tready = 1'b0;
    if (regs_rot_enable) begin
      if (job_open_q) begin
        s_samp_tready = job_slot_match && issue_ok && !prior_wait;
      end else begin
        s_samp_tready = next_ready && slot_older;
      end
    end
  end

  // the input stage takes a beat only when it can be used or dropped here soon, so
  // that samples offered ahead of their matrices or of queue room wait at the source.
  // The job state after this cycle's transfers is used, so that the ready falls as the
  // RE that ends a job leaves the stage unless the next bank is READY.
  // The prior build's stage holds a second beat, which this unit cannot see, so it takes no
  // beat in a cycle in which a beat leaves with another behind it, and decides from the beat
  // at the stage output in the next. A waiting beat counts as taken and admits one behind it
  // only when its job is known, the open one or the one that starts now; when it ends that
  // job, the beat behind needs the bank after.
  assign job_open_next = job_start || (job_open_q && !job_end);
  assign start_one_re = (next_desc.cfg.subcarriers == SUBC_W'(1)) &&
      (next_desc.cfg.symbols == SYMB_W'(1));
  assign head_wait = PRIOR_INPUT && s_samp_tvalid && !beat_fire;
  assign head_last = job_open_q ? re_last : (start_one_re || s_samp_tlast);
  assign head_unplaced = head_wait && (job_open_q ? !job_slot_match : !job_start);
  assign head_ends = head_wait && head_last;
  assign behind_moves = PRIOR_INPUT && beat_fire && samp_rot_behind;
  assign job_open_after = job_open_next && !head_ends;
  assign bank_after = (job_start || skip) ? !next_bank_q : next_bank_q;
  assign ready_after = (store_bank_state[bank_after] == BANK_READY);
  // The queue covers the multiplier's pipeline at one vector every 2 cycles. A single lane
  // at K above 12 takes vectors far more slowly, so a sample of such a job waits at the
  // source while two vectors are queued, to avoid a long queue ahead of it. The limit
  // follows the job of the next beat taken, whatever the K of the vectors ahead.
  always_comb begin
    if (job_open_after) begin
      k_after = job_start ? next_desc.cfg.k : job_desc_q.cfg.k;
    end else begin
      k_after = store_bank_desc[bank_after].cfg.k;
    end
  end
  assign queue_limit = (NUM_LANES == 1 && k_after > K_W'(SLOW_K)) ?
      COUNT_W'(FIFO_DEPTH - 4) : COUNT_W'(FIFO_DEPTH - 1);
  // vectors ahead of the next beat: queued, issued in the cycle before, and in the prior
  // build the one of a beat left waiting at the stage output
  assign queue_ahead = AHEAD_W'(ctx_count) + AHEAD_W'(issued_q) +
      (PRIOR_INPUT ? AHEAD_W'(head_wait) : '0);
  assign rot_samp_enable = regs_rot_enable && !head_unplaced && !behind_moves &&
      (job_open_after || ready_after) && (queue_ahead < AHEAD_W'(queue_limit));

  assign beat_fire = s_samp_tvalid && s_samp_tready;
  assign issue_re = beat_fire && job_open_q;
  assign drop_beat = beat_fire && !job_open_q;
  assign pad_issue = active && job_open_q && !job_slot_match && issue_ok && !prior_busy;
  assign issue = issue_re || pad_issue;
  assign job_start = active && !job_open_q && next_ready && slot_equal;
  assign pop = z_pop_valid && disp_rot_ready;
  assign free_last = pop && ctx_pop.ctx.last;

  // a skip waits while the free port is taken
  assign skip = active && !job_open_q && next_ready && slot_newer && !free_last;

  assign last_by_count = (subcarrier_q == last_subcarrier_q) && (symbol_q == last_symbol_q);
  assign re_last = last_by_count || s_samp_tlast;
  assign job_end = pad_issue || (issue_re && re_last);
  assign zero_group = (group_q >= job_count_q);
  assign frame_err = drop_beat || pad_issue || (issue_re && (s_samp_tlast != last_by_count));

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      job_bank_q <= 1'b0;
      next_bank_q <= 1'b0;
      job_desc_q <= '0;
      job_count_q <= '0;
      last_subcarrier_q <= '0;
      last_symbol_q <= '0;
    end else if (job_start) begin
      job_open_q <= 1'b1;
      job_bank_q <= next_bank_q;
      next_bank_q <= !next_bank_q;
      job_desc_q <= next_desc;
      job_count_q <= store_bank_count[next_bank_q];
      last_subcarrier_q <= next_desc.cfg.subcarriers - SUBC_W'(1);
      last_symbol_q <= next_desc.cfg.symbols - SYMB_W'(1);
    end else if (skip) begin
      next_bank_q <= !next_bank_q;
    end else if (job_end) begin
      job_open_q <= 1'b0;
    end
  end

  // subcarrier, group and symbol counters
  // one enable and a select for each register, because an else-if chain on the exclusive
  // job_start and issue_re is built as a parallel mux whose unused arm is x in the
  // equivalence reference
  assign symbol_end = (subcarrier_q == last_subcarrier_q);
  assign group_end = (group_offset_q == job_desc_q.cfg.group_size - GSIZE_W'(1));
  assign count_restart = job_start || (issue_re && symbol_end);
  assign subcarrier_en = job_start || issue_re;
  assign group_en = count_restart || (issue_re && group_end);
  assign symbol_en = count_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subcarrier_q   <= '0;
      group_offset_q <= '0;
    end else if (subcarrier_en) begin
      subcarrier_q   <= count_restart ? '0 : subcarrier_q + SUBC_W'(1);
      group_offset_q <= (count_restart || group_end) ? '0 : group_offset_q + GSIZE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (group_en) begin
      group_q <= count_restart ? '0 : group_q + GCOUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_q <= '0;
    end else if (symbol_en) begin
      symbol_q <= job_start ? '0 : symbol_q + SYMB_W'(1);
    end
  end

  // entry read
  // the store registers its read data, so the entry of a new group is read in the cycle after
  // the group counter moves, ahead of the next issue. The first RE of a job therefore waits a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= group_en;
    end
  end

  assign rot_store_rd_valid = fetch_q && job_open_q && !zero_group;
  assign rot_store_rd_bank  = job_bank_q;
  assign rot_store_rd_group = GROUP_W'(group_q);

  // first stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      second_q <= 1'b0;
    end else begin
      issued_q <= issue;
      second_q <= issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        if (pad_issue || (ANT_W'(ant) >= job_desc_q.cfg.antennas)) begin
          y_s1[ant] <= '0;
        end else begin
          y_s1[ant] <= s_samp_tdata[ant*CPLX_W+:CPLX_W];
        end
      end
      zero_s1 <= pad_issue || zero_group;
      last_s1 <= pad_issue || re_last;
      pad_s1 <= pad_issue;
      bank_s1 <= job_bank_q;
      job_s1 <= '{
          layers: LAYERS_WIDTH'(job_desc_q.cfg.layers),
          modulation: job_desc_q.cfg.modulation[LAYERS_MAX-1:0],
          k: job_desc_q.cfg.k,
          llr_scale: job_desc_q.cfg.llr_scale,
          llr_clip: job_desc_q.cfg.llr_clip,
          bit_order: job_desc_q.cfg.bit_order,
          job_id: job_desc_q.job_id
      };
    end
  end

  // the store holds the entry until the next fetch
  assign entry_s1 = zero_s1 ? zero_entry() : store_rot_rd_entry;

  // context in detection order
  always_comb begin
    logic [LAYERS_WIDTH-1:0] layers;
    logic [STEP_W-1:0] step;
    logic [PERM_WIDTH-1:0] layer;

    layers = job_s1.layers;
    step = '0;
    layer = '0;

    ctx_s1 = '0;
    ctx_s1.k = job_s1.k;
    ctx_s1.layers = layers;
    ctx_s1.llr_scale = job_s1.llr_scale;
    ctx_s1.llr_clip = job_s1.llr_clip;
    ctx_s1.bit_order = job_s1.bit_order;
    ctx_s1.ns_mant = entry_s1.ns_mant;
    ctx_s1.ns_exp = entry_s1.ns_exp;
    ctx_s1.ped_unit = (QAM1024 || PRIOR_INPUT) ? entry_s1.ped_unit : '0;
    ctx_s1.job_id = job_s1.job_id;
    ctx_s1.last = last_s1;
    ctx_s1.pad = pad_s1;

    // detection index j is step layers-1-j
    for (int index = 0; index < LAYERS_MAX; index++) begin
      if (LAYERS_WIDTH'(index) < layers) begin
        step = STEP_W'(layers - LAYERS_WIDTH'(index + 1));
        layer = PERM_WIDTH'(entry_s1.perm[step]);
        ctx_s1.r_diag[index] = entry_s1.r_diag[step];
        ctx_s1.beta[index] = entry_s1.beta[step];
        ctx_s1.rho[index] = entry_s1.rho[step];
        ctx_s1.perm[index] = layer;
        ctx_s1.modulation[index] = build_modulation(job_s1.modulation[layer]);
      end
    end

    // r_off[j(j-1)/2 + i] is R(layers-1-j, layers-1-i) for i < j, a constant pair per layer count
    for (int row = 1; row < LAYERS_MAX; row++) begin
      for (int other = 0; other < row; other++) begin
        for (int count = row + 1; count <= LAYERS_MAX; count++) begin
          if (layers == LAYERS_WIDTH'(count)) begin
            ctx_s1.r_off[row*(row-1)/2+other] =
                entry_s1.r_off[offdiag_index(count-1-row, count-1-other, LAYERS_MAX)];
          end
        end
      end
    end

    // the limit of 1024-QAM, 2048, is above any K
    ctx_s1.narrow = (layers == LAYERS_WIDTH'(2)) && (ctx_s1.modulation[0] != MOD_QAM1024) &&
        (10'(job_s1.k) >= narrow_limit(ctx_s1.modulation[0]));
  end

  assign ctx_push   = '{bank: bank_s1, ctx: ctx_s1};

  // the first half of the steps in the first phase, the second half in the second
  assign mult_valid = issued_q || second_q;

  // constant indices only, so that no read can pass the last row
  always_comb begin
    for (int row = 0; row < LAYERS_MAX / 2; row++) begin
      mult_qh[row] = '0;
      if (second_q) begin
        if (LAYERS_WIDTH'(row + LAYERS_MAX / 2) < job_s1.layers) begin
          mult_qh[row] = entry_s1.qh[row+LAYERS_MAX/2];
        end
      end else if (LAYERS_WIDTH'(row) < job_s1.layers) begin
        mult_qh[row] = entry_s1.qh[row];
      end
    end
  end

  anp_rotate_mult #(
      .QAM1024   (QAM1024),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_mult (
      .clk              (clk),
      .rst_n            (rst_n),
      .rot_mult_valid   (mult_valid),
      .rot_mult_phase   (second_q),
      .rot_mult_qh      (mult_qh),
      .rot_mult_y       (y_s1),
      .rot_mult_exponent(entry_s1.exponent),
      .mult_rot_valid   (mult_rot_valid),
      .mult_rot_z       (mult_rot_z)
  );

  // contexts wait beside the results
  anp_fifo #(
      .WIDTH($bits(ctx_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_ctx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issued_q),
      .push_ready(ctx_push_ready),
      .push_data (ctx_push),
      .pop_valid (ctx_pop_valid),
      .pop_ready (pop),
      .pop_data  (ctx_pop),
      .count     (ctx_count)
  );

  anp_fifo #(
      .WIDTH($bits(z_vec_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_z_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mult_rot_valid),
      .push_ready(z_push_ready),
      .push_data (mult_rot_z),
      .pop_valid (z_pop_valid),
      .pop_ready (pop),
      .pop_data  (z_pop),
      .count     (z_count)
  );

  assign rot_disp_valid = z_pop_valid;

  // detection order, z[j] is step layers-1-j, sign-extended to the container width
  always_comb begin
    logic [STEP_W-1:0] z_index;
    rot_disp_vec.ctx = build_ctx(ctx_pop.ctx);
    rot_disp_vec.ctx.prior_en = pop_prior_en;
    rot_disp_vec.ctx.ped_down = pop_ped_down;
    rot_disp_vec.z = '0;
    for (int index = 0; index < LAYERS_MAX; index++) begin
      z_index = STEP_W'(ctx_pop.ctx.layers - LAYERS_WIDTH'(index + 1));
      if (LAYERS_WIDTH'(index) < ctx_pop.ctx.layers) begin
        rot_disp_vec.z[index].re = Z_W_MAX'($signed(z_pop[z_index][0]));
        rot_disp_vec.z[index].im = Z_W_MAX'($signed(z_pop[z_index][1]));
      end
    end
  end

  // bank release and start
  assign rot_store_start = job_start;
  assign rot_store_start_bank = next_bank_q;
  assign rot_store_free = free_last || skip;
  assign rot_store_free_bank = free_last ? ctx_pop.bank : next_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_regs_frame_err <= 1'b0;
      rot_regs_job_skip  <= 1'b0;
    end else begin
      rot_regs_frame_err <= frame_err;
      rot_regs_job_skip  <= skip;
    end
  end

  // prior stream
  // a prior job takes an RE only with a beat on each stream. The beat at the prior stage is
  // dropped or cuts the job's priors before any RE or pad RE of the job issues, so that at most
  // one framing event falls in a cycle
  if (PRIOR_INPUT) begin : g_prior
    localparam int SLOTS = out_bits(QAM1024, LAYERS_MAX);
    localparam int LAYER_SLOTS = layer_bits(QAM1024);
    localparam int AXIS_BITS = QAM1024 ? AXIS_BITS_MAX : AXIS_BITS_MAX - 1;

    typedef logic [SLOTS-1:0][LLR_W-1:0] code_vec_t;
    typedef bprior_t [LAYERS_MAX-1:0][1:0][AXIS_BITS-1:0] prior_vec_t;

    typedef struct packed {
      logic prior_en;
      logic [PD_W-1:0] ped_down;
      code_vec_t code;
    } code_entry_t;

    logic prior_seen;
    logic [SLOT_W-1:0] prior_behind;
    logic [SLOT_W-1:0] prior_ahead;
    logic [SLOT_W-1:0] drop_slot_q;
    logic err_q;
    logic [SLOTS-1:0] slot_read;
    code_vec_t code_in;
    code_vec_t code_s1;
    code_entry_t code_push;
    code_entry_t code_pop;
    logic code_pop_valid;
    logic map_valid;
    prior_vec_t map_prior;
    prior_vec_t prior_pop;
    logic map_pop_valid;

    // the pop count follows the context queue, whose credit bounds all three
    /* verilator lint_off UNUSEDSIGNAL */
    logic code_push_ready;
    logic map_push_ready;
    logic [COUNT_W-1:0] code_count;
    logic [COUNT_W-1:0] map_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rot_prior_enable = regs_rot_enable;

    // beat against the open job
    assign prior_live = regs_rot_enable && job_open_q && job_desc_q.cfg.prior_en && !prior_cut_q;
    assign prior_seen = prior_live && s_prior_tvalid;
    assign prior_behind = job_desc_q.slot - s_prior_tuser;
    assign prior_ahead = s_prior_tuser - job_desc_q.slot;
    assign prior_drop_run = prior_seen && prior_drop_q && (s_prior_tuser == drop_slot_q);
    assign prior_older = prior_seen && !prior_drop_run && (prior_behind != '0) &&
        !prior_behind[SLOT_W-1];
    assign prior_newer = prior_seen && !prior_drop_run && (prior_ahead != '0) &&
        (prior_ahead <= SLOT_W'(1 << (SLOT_W - 1)));
    assign prior_match = prior_seen && !prior_drop_run && (prior_ahead == '0);
    assign prior_busy = prior_drop_run || prior_older || prior_newer;
    assign prior_wait = prior_live && !prior_match;
    assign prior_take = prior_match && issue_re;
    assign s_prior_tready = prior_drop_run || prior_older || prior_take;

    // framing events
    assign prior_early = prior_take && s_prior_tlast && !re_last;
    assign prior_unended = prior_live && job_end && !(prior_take && s_prior_tlast);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prior_cut_q <= 1'b0;
      end else if (job_start) begin
        prior_cut_q <= 1'b0;
      end else if (prior_newer || prior_early) begin
        prior_cut_q <= 1'b1;
      end
    end

    // a beat of another slot number ends the drop and is then taken as any other
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prior_drop_q <= 1'b0;
        drop_slot_q  <= '0;
      end else if (prior_unended) begin
        prior_drop_q <= 1'b1;
        drop_slot_q  <= job_desc_q.slot;
      end else if (prior_seen && prior_drop_q && (!prior_drop_run || s_prior_tlast)) begin
        prior_drop_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_q <= 1'b0;
      end else begin
        err_q <= prior_older || prior_newer || prior_early || prior_unended;
      end
    end

    assign rot_regs_prior_err = err_q;

    // codes of the job's slots, clipped to LLR_CLIP, none on a zero entry
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic signed [LLR_W_MAX:0] value;
        logic signed [LLR_W_MAX:0] limit;
        mod_e modulation;

        modulation = build_modulation(job_desc_q.cfg.modulation[slot/LAYER_SLOTS]);
        slot_read[slot] = (LAYERS_W'(slot / LAYER_SLOTS) < job_desc_q.cfg.layers) &&
            (4'(slot % LAYER_SLOTS) < {axis_bits(modulation), 1'b0});
        value = (LLR_W_MAX + 1)'($signed(s_prior_tdata[slot*LLR_W+:LLR_W]));
        limit = $signed({2'b00, job_desc_q.cfg.llr_clip});
        if (value > limit) begin
          value = limit;
        end else if (value < -limit) begin
          value = -limit;
        end
        code_in[slot] = (prior_take && slot_read[slot] && !zero_group) ? LLR_W'(value) : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (issue) begin
        code_s1  <= code_in;
        prior_s1 <= job_desc_q.cfg.prior_en && (pad_issue || !zero_group);
      end
    end

    assign code_push = '{prior_en: prior_s1, ped_down: entry_s1.ped_down, code: code_s1};

    anp_fifo #(
        .WIDTH($bits(code_entry_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_code_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(issued_q),
        .push_ready(code_push_ready),
        .push_data (code_push),
        .pop_valid (code_pop_valid),
        .pop_ready (pop),
        .pop_data  (code_pop),
        .count     (code_count)
    );

    // signs and penalties in detection order, beside the products
    anp_prior_map #(
        .QAM1024   (QAM1024),
        .LAYERS_MAX(LAYERS_MAX),
        .LLR_W     (LLR_W)
    ) u_map (
        .clk               (clk),
        .rst_n             (rst_n),
        .rot_map_valid     (mult_valid),
        .rot_map_phase     (second_q),
        .rot_map_code      (code_s1),
        .rot_map_layers    (job_s1.layers),
        .rot_map_perm      (ctx_s1.perm),
        .rot_map_modulation(ctx_s1.modulation),
        .rot_map_bit_order (job_s1.bit_order),
        .rot_map_wm        (entry_s1.prior_wm),
        .map_rot_valid     (map_valid),
        .map_rot_prior     (map_prior)
    );

    anp_fifo #(
        .WIDTH($bits(prior_vec_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_map_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(map_valid),
        .push_ready(map_push_ready),
        .push_data (map_prior),
        .pop_valid (map_pop_valid),
        .pop_ready (pop),
        .pop_data  (prior_pop),
        .count     (map_count)
    );

    assign prior_pop_valid = code_pop_valid && map_pop_valid;
    assign pop_prior_en = code_pop.prior_en;
    assign pop_ped_down = code_pop.ped_down;

    // shared containers, sign-extended codes and zero past the build
    always_comb begin
      rot_disp_prior = '0;
      rot_disp_code  = '0;
      for (int index = 0; index < LAYERS_MAX; index++) begin
        for (int axis = 0; axis < 2; axis++) begin
          for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
            rot_disp_prior.axis[index][axis].bits[bit_index] = prior_pop[index][axis][bit_index];
          end
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        rot_disp_code.code[slot] = LLR_W_MAX'($signed(code_pop.code[slot]));
      end
    end
  end else begin : g_no_prior
    assign rot_prior_enable = 1'b0;
    assign s_prior_tready = 1'b0;
    assign rot_regs_prior_err = 1'b0;
    assign rot_disp_prior = '0;
    assign rot_disp_code = '0;
    assign prior_live = 1'b0;
    assign prior_drop_run = 1'b0;
    assign prior_older = 1'b0;
    assign prior_newer = 1'b0;
    assign prior_match = 1'b0;
    assign prior_busy = 1'b0;
    assign prior_wait = 1'b0;
    assign prior_take = 1'b0;
    assign prior_early = 1'b0;
    assign prior_unended = 1'b0;
    assign prior_cut_q = 1'b0;
    assign prior_drop_q = 1'b0;
    assign prior_s1 = 1'b0;
    assign prior_pop_valid = 1'b0;
    assign pop_prior_en = 1'b0;
    assign pop_ped_down = '0;
  end

endmodule
