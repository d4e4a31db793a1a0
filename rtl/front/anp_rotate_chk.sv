module anp_rotate_chk
  import anp_pkg::*;
#(
    parameter  int NUM_LANES    = NUM_LANES_DEF,
    parameter  bit QAM1024      = QAM1024_DEF,
    parameter  int LAYERS_MAX   = LAYERS_MAX_DEF,
    parameter  bit PRIOR_INPUT  = PRIOR_INPUT_DEF,
    parameter  int LLR_W        = LLR_W_DEF,
    localparam int PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic        [ SAMP_DATA_W-1:0]               s_samp_tdata,
    input logic        [ SAMP_USER_W-1:0]               s_samp_tuser,
    input logic                                         s_samp_tlast,
    input logic                                         s_samp_tvalid,
    input logic                                         s_samp_tready,
    input logic        [PRIOR_DATA_W-1:0]               s_prior_tdata,
    input logic        [ SAMP_USER_W-1:0]               s_prior_tuser,
    input logic                                         s_prior_tlast,
    input logic                                         s_prior_tvalid,
    input logic                                         s_prior_tready,
    input logic                                         regs_rot_enable,
    input logic                                         rot_samp_enable,
    input logic                                         rot_prior_enable,
    input logic                                         rot_regs_frame_err,
    input logic                                         rot_regs_job_skip,
    input logic                                         rot_regs_prior_err,
    input bank_state_e [   NUM_BANKS-1:0]               store_bank_state,
    input desc_t       [   NUM_BANKS-1:0]               store_bank_desc,
    input logic        [   NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count,
    input logic                                         rot_store_start,
    input logic                                         rot_store_start_bank,
    input logic                                         rot_store_free,
    input logic                                         rot_store_free_bank,
    input logic                                         rot_store_rd_valid,
    input logic                                         rot_store_rd_bank,
    input logic        [     GROUP_W-1:0]               rot_store_rd_group,
    input grp_entry_t                                   store_rot_rd_entry,
    input logic                                         rot_disp_valid,
    input logic                                         disp_rot_ready,
    input vec_t                                         rot_disp_vec,
    input dprior_t                                      rot_disp_prior,
    input pcode_t                                       rot_disp_code,
    input logic                                         job_open_q,
    input desc_t                                        job_desc_q,
    input logic                                         job_slot_match,
    input logic                                         issued_q,
    input logic                                         fetch_q,
    input logic                                         job_end,
    input logic                                         next_bank_q,
    input logic        [      SUBC_W-1:0]               subcarrier_q,
    input logic        [      SYMB_W-1:0]               symbol_q,
    input logic        [      SUBC_W-1:0]               last_subcarrier_q,
    input logic        [      SYMB_W-1:0]               last_symbol_q,
    input logic                                         issue_re,
    input logic                                         samp_rot_behind,
    input logic                                         pad_issue,
    input logic                                         re_last,
    input logic                                         zero_group,
    input logic                                         pop,
    input logic                                         prior_live,
    input logic                                         prior_take,
    input logic                                         prior_wait,
    input logic                                         prior_cut_q,
    input logic                                         prior_drop_q,
    input logic                                         prior_older,
    input logic                                         prior_newer,
    input logic                                         prior_early,
    input logic                                         prior_unended,
    input logic                                         prior_pop_valid
);

  localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX);
  localparam int TRACK_DEPTH = 8;
  localparam int QUEUE_DEPTH = 6;
  localparam int SLOW_K = 12;
  localparam int TRACK_PTR_W = $clog2(TRACK_DEPTH);

  typedef struct packed {
    logic prior_job;
    logic zero_group;
    logic pad;
  } track_t;

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!chk_rst_n);

  // known outputs
  a_controls_known :
  assert property (!$isunknown(
      {
        s_samp_tready,
        rot_regs_frame_err,
        rot_regs_job_skip,
        rot_store_start,
        rot_store_free,
        rot_store_rd_valid,
        rot_disp_valid
      }
  ));

  a_vec_known :
  assert property (rot_disp_valid |-> !$isunknown(rot_disp_vec));

  a_read_known :
  assert property (rot_store_rd_valid |-> !$isunknown({rot_store_rd_bank, rot_store_rd_group}));

  a_bank_known :
  assert property (rot_store_start || rot_store_free |-> !$isunknown(
      {rot_store_start_bank, rot_store_free_bank}
  ));

  // dispatcher handshake
  a_disp_hold :
  assert property (rot_disp_valid && !disp_rot_ready |=> rot_disp_valid && $stable(rot_disp_vec));

  a_pad_is_last :
  assert property (rot_disp_valid && rot_disp_vec.ctx.pad |-> rot_disp_vec.ctx.last &&
      rot_disp_vec.z == '0);

  // a z component that the build's width holds, sign-extended into the container
  function automatic bit z_in_build(input logic [Z_W_MAX-1:0] value);
    return (value[Z_W_MAX-1:Z_WIDTH-1] == '0) || (value[Z_W_MAX-1:Z_WIDTH-1] == '1);
  endfunction

  for (genvar index = 0; index < LAYERS_MAX; index++) begin : g_layer
    a_z_in_build :
    assert property (rot_disp_valid |-> z_in_build(
        rot_disp_vec.z[index].re
    ) && z_in_build(
        rot_disp_vec.z[index].im
    ));

    if (!QAM1024) begin : g_no_qam1024
      a_no_qam1024 :
      assert property (rot_disp_valid |-> rot_disp_vec.ctx.modulation[index] != MOD_QAM1024);
    end
  end

  // layers past the job and past the build are zero
  a_layers_in_build :
  assert property (rot_disp_valid |-> 32'(rot_disp_vec.ctx.layers) <= LAYERS_MAX);

  for (genvar index = 0; index < NUM_LAYERS_MAX; index++) begin : g_unused
    a_unused_layer_zero :
    assert property (rot_disp_valid && (32'(rot_disp_vec.ctx.layers) <= index) |->
        rot_disp_vec.z[index] == '0 && rot_disp_vec.ctx.r_diag[index] == '0 &&
        rot_disp_vec.ctx.perm[index] == '0 && rot_disp_vec.ctx.beta[index] == '0 &&
        rot_disp_vec.ctx.rho[index] == '0);
  end

  for (genvar index = 0; index < NUM_OFFDIAG_MAX; index++) begin : g_offdiag
    a_unused_offdiag_zero :
    assert property (rot_disp_valid &&
        (32'(rot_disp_vec.ctx.layers) * (32'(rot_disp_vec.ctx.layers) - 1) / 2 <= index) |->
        rot_disp_vec.ctx.r_off[index] == '0);
  end

  a_narrow_not_qam1024 :
  assert property (rot_disp_valid && rot_disp_vec.ctx.modulation[0] == MOD_QAM1024 |->
      !rot_disp_vec.ctx.narrow);

  if (!QAM1024) begin : g_no_qam1024
    a_no_ped_unit :
    assert property (rot_disp_valid && !rot_disp_vec.ctx.prior_en |-> rot_disp_vec.ctx.ped_unit == '0);
  end

  // store use
  a_ready_needs_enable :
  assert property (!regs_rot_enable |-> !s_samp_tready);

  a_stage_needs_enable :
  assert property (rot_samp_enable |-> regs_rot_enable);

  // with the stage enabled, a beat of the open job waits only behind the previous issue, a fetch
  // or its prior beat
  a_stage_enable_takes :
  assert property (rot_samp_enable && job_open_q && s_samp_tvalid && job_slot_match && !issued_q
      && !fetch_q && !prior_wait |-> s_samp_tready);

  // the first RE of a job waits for the fetch of its entry
  a_fetch_after_start :
  assert property (rot_store_start |=> fetch_q && !s_samp_tready);

  // the RE that ends a job lowers the stage's ready unless the next bank is READY
  a_end_holds_stage :
  assert property (job_end && (store_bank_state[next_bank_q] != BANK_READY) |-> !rot_samp_enable);

  // REs of the open job after the one at the counters
  int   res_left;
  logic head_waits;

  assign res_left = (int'(last_symbol_q) - int'(symbol_q)) * (int'(last_subcarrier_q) + 1) +
      int'(last_subcarrier_q) - int'(subcarrier_q);
  assign head_waits = s_samp_tvalid && !s_samp_tready;

  // The prior build's stage holds a second beat behind the one offered here, which the
  // unit cannot see, so no beat is taken as one leaves with another behind it. The job
  // counts as closed for the beat behind once the offered beat ends it, a waiting beat whose
  // job is neither open nor starting takes no beat behind it, and a starting job of one RE
  // needs the bank after it READY.
  if (PRIOR_INPUT) begin : g_prior_stage
    logic next_one_re;
    logic after_ready;

    assign next_one_re = (store_bank_desc[next_bank_q].cfg.subcarriers == SUBC_W'(1)) &&
        (store_bank_desc[next_bank_q].cfg.symbols == SYMB_W'(1));
    assign after_ready = (store_bank_state[!next_bank_q] == BANK_READY);

    a_wait_end_holds_stage :
    assert property (job_open_q && head_waits && (res_left == 0 || s_samp_tlast) &&
        (store_bank_state[next_bank_q] != BANK_READY) |-> !rot_samp_enable);

    a_other_slot_holds_stage :
    assert property (job_open_q && head_waits && s_samp_tuser != job_desc_q.slot |->
        !rot_samp_enable);

    a_no_job_holds_stage :
    assert property (!job_open_q && head_waits && !rot_store_start |-> !rot_samp_enable);

    a_start_one_holds_stage :
    assert property (rot_store_start && next_one_re && !after_ready |-> !rot_samp_enable);

    a_behind_moves_holds_stage :
    assert property (s_samp_tvalid && s_samp_tready && samp_rot_behind |-> !rot_samp_enable);

    c_start_one_re :
    cover property (rot_store_start && next_one_re && head_waits);

    c_behind_one_re :
    cover property (s_samp_tvalid && s_samp_tready && samp_rot_behind && job_end && next_one_re);
  end

  a_read_spacing :
  assert property (rot_store_rd_valid |=> !rot_store_rd_valid);

  a_read_on_read :
  assert property (rot_store_rd_valid |-> store_bank_state[rot_store_rd_bank] == BANK_READ);

  a_start_on_ready :
  assert property (rot_store_start |-> store_bank_state[rot_store_start_bank] == BANK_READY);

  a_free_owned :
  assert property (rot_store_free |->
      store_bank_state[rot_store_free_bank] inside {BANK_READY, BANK_READ});

  a_start_other_bank :
  assert property (rot_store_start && rot_store_free |-> rot_store_start_bank != rot_store_free_bank);

  // issue facts of the vectors in the queues, oldest first
  logic track_push;
  track_t track_in;
  track_t track_head;
  track_t [TRACK_DEPTH-1:0] track_q;
  logic [TRACK_PTR_W-1:0] track_head_q;
  logic [TRACK_PTR_W-1:0] track_tail_q;
  logic [TRACK_PTR_W:0] track_count_q;

  assign track_push = issue_re || pad_issue;
  assign track_in   = '{prior_job: job_desc_q.cfg.prior_en, zero_group: zero_group, pad: pad_issue};
  assign track_head = track_q[track_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_head_q  <= '0;
      track_tail_q  <= '0;
      track_count_q <= '0;
    end else begin
      if (track_push) begin
        track_tail_q <= track_tail_q + TRACK_PTR_W'(1);
      end
      if (pop) begin
        track_head_q <= track_head_q + TRACK_PTR_W'(1);
      end
      if (track_push != pop) begin
        track_count_q <= track_push ? track_count_q + 1'b1 : track_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_push) begin
      track_q[track_tail_q] <= track_in;
    end
  end

  a_track_room :
  assert property (track_push |-> track_count_q < (TRACK_PTR_W + 1)'(TRACK_DEPTH));

  // output queue of six vectors
  a_queue_in_depth :
  assert property (track_count_q <= (TRACK_PTR_W + 1)'(QUEUE_DEPTH));

  a_queue_room_takes :
  assert property (regs_rot_enable && job_open_q && s_samp_tvalid && job_slot_match && !issued_q
      && !fetch_q && !prior_wait && track_count_q < (TRACK_PTR_W + 1)'(QUEUE_DEPTH) |->
      s_samp_tready);

  // the stage is enabled only with room for two beats past the issued vectors and, in the
  // prior build, a beat waiting at the stage output, and a single lane keeps at most one
  // vector queued ahead of a beat of a job at K above 12
  a_enable_room :
  assert property (rot_samp_enable |-> 32'(track_count_q) + 32'(PRIOR_INPUT && head_waits) <
      QUEUE_DEPTH - 1);

  // and with that room it is enabled for a beat of the open job that neither ends the job
  // nor leaves with a beat behind it
  a_room_enables :
  assert property (regs_rot_enable && job_open_q && !job_end &&
      !(s_samp_tvalid && s_samp_tready && samp_rot_behind) &&
      !(head_waits && (s_samp_tuser != job_desc_q.slot || res_left == 0 || s_samp_tlast)) &&
      (NUM_LANES > 1 || int'(job_desc_q.cfg.k) <= SLOW_K) &&
      32'(track_count_q) + 32'(PRIOR_INPUT && head_waits) < QUEUE_DEPTH - 1 |->
      rot_samp_enable);

  if (NUM_LANES == 1) begin : g_one_lane
    a_slow_room_open :
    assert property (rot_samp_enable && job_open_q && !s_samp_tvalid &&
        int'(job_desc_q.cfg.k) > SLOW_K |-> 32'(track_count_q) < QUEUE_DEPTH - 4);

    a_slow_room_next :
    assert property (rot_samp_enable && !job_open_q && !s_samp_tvalid &&
        int'(store_bank_desc[next_bank_q].cfg.k) > SLOW_K |-> 32'(track_count_q) < QUEUE_DEPTH - 4);

    c_slow_after_fast :
    cover property (rot_samp_enable && !job_open_q && !s_samp_tvalid &&
        int'(store_bank_desc[next_bank_q].cfg.k) > SLOW_K && int'(job_desc_q.cfg.k) <= SLOW_K);
  end

  c_queue_full :
  cover property (track_count_q == (TRACK_PTR_W + 1)'(QUEUE_DEPTH));

  a_track_vec_issued :
  assert property (rot_disp_valid |-> track_count_q != '0 && track_head.pad == rot_disp_vec.ctx.pad);

  // an RE whose group lies beyond the written count leaves as one without priors
  a_zero_group_no_prior :
  assert property (rot_disp_valid && track_head.zero_group && !track_head.pad |->
      !rot_disp_vec.ctx.prior_en && rot_disp_code == '0 && rot_disp_prior == '0);

  // prior stream
  a_prior_controls_known :
  assert property (!$isunknown({s_prior_tready, rot_prior_enable, rot_regs_prior_err}));

  a_prior_known :
  assert property (rot_disp_valid |-> !$isunknown({rot_disp_prior, rot_disp_code}));

  a_prior_stage_enable :
  assert property (rot_prior_enable == (PRIOR_INPUT && regs_rot_enable));

  a_prior_ready_needs_enable :
  assert property (!regs_rot_enable |-> !s_prior_tready);

  // a beat leaves the stage only while a prior job with uncut priors is open
  a_prior_beat_in_job :
  assert property (s_prior_tvalid && s_prior_tready |-> prior_live);

  a_prior_cut_takes_none :
  assert property (prior_cut_q |-> !s_prior_tready);

  // an RE of such a job leaves with the beat of its own slot
  a_prior_paired :
  assert property (issue_re && prior_live |-> prior_take && s_prior_tvalid && s_prior_tready &&
      s_prior_tuser == s_samp_tuser);

  a_prior_take_with_re :
  assert property (prior_take |-> issue_re);

  a_pad_takes_no_prior :
  assert property (pad_issue |-> !s_prior_tready);

  a_newer_waits :
  assert property (prior_newer |-> !s_prior_tready);

  a_older_dropped :
  assert property (prior_older |-> s_prior_tready && !issue_re && !pad_issue);

  // one framing event a cycle, each one error pulse
  a_prior_events_onehot :
  assert property ($onehot0({prior_older, prior_newer, prior_early, prior_unended}));

  a_prior_err_pulse :
  assert property (rot_regs_prior_err == $past(
      prior_older || prior_newer || prior_early || prior_unended
  ));

  a_early_not_last :
  assert property (prior_early |-> prior_take && !re_last);

  a_unended_sets_drop :
  assert property (prior_unended |=> prior_drop_q);

  // vector side
  a_prior_hold :
  assert property (rot_disp_valid && !disp_rot_ready |=> $stable({rot_disp_prior, rot_disp_code}));

  a_prior_zero_without_job :
  assert property (rot_disp_valid && (!rot_disp_vec.ctx.prior_en || rot_disp_vec.ctx.pad) |->
      rot_disp_prior == '0 && rot_disp_code == '0);

  a_ped_down_prior_only :
  assert property (rot_disp_valid && !rot_disp_vec.ctx.prior_en |-> rot_disp_vec.ctx.ped_down == '0);

  a_ped_down_range :
  assert property (rot_disp_valid |-> 32'(rot_disp_vec.ctx.ped_down) <= PED_DOWN_MAX);

  for (genvar index = 0; index < NUM_LAYERS_MAX; index++) begin : g_prior_layer
    a_prior_unused_layer_zero :
    assert property (rot_disp_valid && (32'(rot_disp_vec.ctx.layers) <= index) |->
        rot_disp_prior.axis[index] == '0);

    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      for (genvar bit_index = 0; bit_index < AXIS_BITS_MAX; bit_index++) begin : g_bit
        a_pen_range :
        assert property (rot_disp_valid |->
            32'(rot_disp_prior.axis[index][axis].bits[bit_index].pen) <= 16252);
      end
    end
  end

  function automatic bit code_in_clip(input logic [LLR_W_MAX-1:0] code,
                                      input logic [LLR_CLIP_W-1:0] clip);
    logic signed [LLR_W_MAX:0] value;
    logic signed [LLR_W_MAX:0] limit;
    value = (LLR_W_MAX + 1)'($signed(code));
    limit = $signed({2'b00, clip});
    return (value <= limit) && (value >= -limit);
  endfunction

  for (genvar slot = 0; slot < NUM_BITS_MAX; slot++) begin : g_code
    a_code_clipped :
    assert property (rot_disp_valid |-> code_in_clip(
        rot_disp_code.code[slot], rot_disp_vec.ctx.llr_clip
    ));

    if (slot >= out_bits(QAM1024, LAYERS_MAX)) begin : g_past_build
      a_code_past_build_zero :
      assert property (rot_disp_valid |-> rot_disp_code.code[slot] == '0);
    end
  end

  if (PRIOR_INPUT) begin : g_prior
    a_prior_queue_with_vec :
    assert property (pop |-> prior_pop_valid);

    a_written_group_prior :
    assert property (rot_disp_valid && track_head.prior_job && !track_head.zero_group &&
        !track_head.pad |-> rot_disp_vec.ctx.prior_en);

    // a pad RE keeps its job's flag, also past the written count
    a_pad_prior_flag :
    assert property (rot_disp_valid && track_head.pad |->
        rot_disp_vec.ctx.prior_en == track_head.prior_job);

    c_zero_group_prior_job :
    cover property (pop && track_head.prior_job && track_head.zero_group && !track_head.pad);

    c_zero_group_pad :
    cover property (pop && track_head.prior_job && track_head.zero_group && track_head.pad);
  end else begin : g_no_prior
    a_prior_tied_off :
    assert property (!s_prior_tready && !rot_prior_enable && !rot_regs_prior_err &&
        !prior_live && !prior_cut_q && !prior_drop_q);

    a_prior_vec_tied_off :
    assert property (rot_disp_valid |-> rot_disp_prior == '0 && rot_disp_code == '0 &&
        !rot_disp_vec.ctx.prior_en);
  end

endmodule
