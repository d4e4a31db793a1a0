module anp_regs_chk
  import anp_pkg::*;
#(
    parameter bit QAM1024      = QAM1024_DEF,
    parameter int LAYERS_MAX   = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT  = PRIOR_INPUT_DEF,
    parameter int IRQ_W        = 8,
    parameter int COMMIT_ERR_W = 11
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic [    APB_DATA_W-1:0]            prdata,
    input logic                                 pready,
    input logic                                 pslverr,
    input logic                                 enable_q,
    input logic                                 configured_q,
    input logic                                 armed_q,
    input logic [      LAYERS_W-1:0]            shadow_layers,
    input logic [NUM_LAYERS_MAX-1:0][MOD_W-1:0] shadow_modulation,
    input logic [NUM_LAYERS_MAX-1:0]            shadow_q1024,
    input logic [        NEXP_W-1:0]            shadow_noise_exp,
    input logic                                 shadow_prior_en,
    input logic [   LLR_SCALE_W-1:0]            shadow_llr_scale,
    input cfg_t                                 pending_q,
    input cfg_t                                 active_q,
    input logic                                 commit_request,
    input logic                                 commit_accept,
    input logic                                 commit_refuse,
    input logic [  COMMIT_ERR_W-1:0]            commit_err_q,
    input logic                                 ingest_regs_job_start,
    input logic [      JOB_ID_W-1:0]            regs_ingest_job_id,
    input cfg_t                                 regs_ingest_cfg,
    input logic                                 regs_ingest_enable,
    input logic                                 regs_rot_enable,
    input logic                                 rot_regs_prior_err,
    input logic [         IRQ_W-1:0]            irq_status_q,
    input logic [         IRQ_W-1:0]            irq_enable_q,
    input logic                                 irq
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int IRQ_CFG_TAKEN = 0;
  localparam int IRQ_COMMIT_ERR = 2;
  localparam int ERR_DIMENSIONS = 1;
  localparam int ERR_Q1024 = 8;
  localparam int ERR_NOISE_EXP = 9;
  localparam int ERR_PRIOR = 10;
  localparam int IRQ_PRIOR_FRAME = 7;

  logic [NUM_LAYERS_MAX-1:0] q1024_used;
  logic                      layers_refused;
  logic                      noise_exp_set;
  logic                      codes_known;
  logic                      codes_in_build;
  logic                      sets_in_build;
  logic                      pending_formed;
  logic                      prior_refused;
  logic                      prior_in_build;
  logic                      pending_scale_ok;

  // rm = floor(2^(f+7)/F + 1/2) holds exactly when (2rm - 1) F <= 2^(f+8) < (2rm + 1) F
  function automatic logic scale_matches(logic [RM_W-1:0] rm, logic [RF_W-1:0] rf,
                                         logic [LLR_SCALE_W-1:0] scale);
    int unsigned length;
    longint unsigned power;
    length = $clog2(int'(scale) + 1);
    if (!PRIOR_INPUT || (scale == '0)) return (rm == '0) && (rf == '0);
    power = longint'(1) << (length + 8);
    return (int'(rf) == length) && ((2 * longint'(rm) - 1) * scale <= power)
        && (power < (2 * longint'(rm) + 1) * scale);
  endfunction

  always_comb begin
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      q1024_used[layer] = shadow_q1024[layer] && (LAYERS_W'(layer) < shadow_layers);
    end
  end

  assign noise_exp_set  = shadow_noise_exp != '0;
  assign layers_refused = (shadow_layers == '0) || (shadow_layers > LAYERS_W'(LAYERS_MAX));

  // modulation codes and noise exponent of the offered sets
  always_comb begin
    codes_known = 1'b1;
    codes_in_build = QAM1024 || ((pending_q.noise_exp == '0) && (active_q.noise_exp == '0));
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      if ((pending_q.modulation[layer] > MOD_QAM1024)
          || (active_q.modulation[layer] > MOD_QAM1024)) begin
        codes_known = 1'b0;
      end
      if (!QAM1024 && (pending_q.modulation[layer] == MOD_QAM1024
          || active_q.modulation[layer] == MOD_QAM1024)) begin
        codes_in_build = 1'b0;
      end
    end
  end

  // layer counts and layers beyond the build
  always_comb begin
    sets_in_build = (pending_q.layers <= LAYERS_W'(LAYERS_MAX))
        && (active_q.layers <= LAYERS_W'(LAYERS_MAX));
    for (int layer = LAYERS_MAX; layer < NUM_LAYERS_MAX; layer++) begin
      if ((pending_q.modulation[layer] != MOD_QPSK) || (active_q.modulation[layer] != MOD_QPSK)) begin
        sets_in_build = 1'b0;
      end
    end
  end

  assign prior_refused = shadow_prior_en && (!PRIOR_INPUT || (shadow_llr_scale == '0));
  assign pending_scale_ok = scale_matches(pending_q.prior_rm, pending_q.prior_rf, shadow_llr_scale);

  // prior fields stay zero without the option
  assign prior_in_build = PRIOR_INPUT || ((pending_q.prior_en == 1'b0) && (active_q.prior_en == 1'b0)
      && (pending_q.prior_rm == '0) && (pending_q.prior_rf == '0) && (active_q.prior_rm == '0)
      && (active_q.prior_rf == '0));

  // the pending set a commit of the current shadow set would give
  always_comb begin
    pending_formed = (pending_q.noise_exp == (QAM1024 ? shadow_noise_exp : '0))
        && (pending_q.layers == shadow_layers)
        && (pending_q.prior_en == (PRIOR_INPUT && shadow_prior_en)) && pending_scale_ok;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      if (QAM1024 && shadow_q1024[layer]) begin
        if (pending_q.modulation[layer] != MOD_QAM1024) pending_formed = 1'b0;
      end else if (pending_q.modulation[layer] != mod_e'({1'b0, shadow_modulation[layer]})) begin
        pending_formed = 1'b0;
      end
    end
  end

  // apb completer
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !(pready && !pwrite) |-> prdata == '0);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pslverr |-> prdata == '0);

  // through reset and at the first edge after it
  a_not_ready_in_reset :
  assert property (@(posedge clk) !chk_rst_n |-> !pready);

  // arm
  a_armed_by_commit :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_accept |=> armed_q);

  a_armed_cleared_at_start :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      armed_q && ingest_regs_job_start && !commit_accept |=> !armed_q);

  a_armed_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) armed_q && !ingest_regs_job_start |=> armed_q);

  a_disarmed_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !armed_q && !commit_accept |=> !armed_q);

  a_configured_sticky :
  assert property (@(posedge clk) disable iff (!chk_rst_n) configured_q |=> configured_q);

  a_configured_armed :
  assert property (@(posedge clk) disable iff (!chk_rst_n) armed_q |-> configured_q);

  // configuration sets
  a_pending_only_by_commit :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !commit_accept |=> $stable(pending_q));

  a_refused_keeps_pending :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_refuse |=> $stable(pending_q));

  a_refused_keeps_arm :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse && !ingest_regs_job_start |=> $stable(
      armed_q
  ));

  a_refused_flagged :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_refuse |=> irq_status_q[IRQ_COMMIT_ERR]);

  a_active_taken :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      armed_q && ingest_regs_job_start |=> active_q == $past(
      pending_q
  ) && irq_status_q[IRQ_CFG_TAKEN]);

  a_active_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      !(armed_q && ingest_regs_job_start) |=> $stable(
      active_q
  ));

  a_codes_known :
  assert property (@(posedge clk) disable iff (!chk_rst_n) codes_known);

  a_codes_in_build :
  assert property (@(posedge clk) disable iff (!chk_rst_n) codes_in_build);

  // the shadow is unchanged in the cycle after a commit, which is a ctrl write
  a_pending_formed :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_accept |=> pending_formed);

  a_sets_in_build :
  assert property (@(posedge clk) disable iff (!chk_rst_n) sets_in_build);

  // layer count reason
  a_layers_refused :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse && layers_refused |=> commit_err_q[ERR_DIMENSIONS]);

  a_layers_refuses :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_request && layers_refused |-> commit_refuse);

  // 1024-QAM reasons
  a_q1024_refused :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse |=> commit_err_q[ERR_Q1024] == (!QAM1024 && $past(
      q1024_used
  ) != '0));

  a_q1024_refuses :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_request && !QAM1024 && (q1024_used != '0) |-> commit_refuse);

  a_noise_exp_refused :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse |=> commit_err_q[ERR_NOISE_EXP] == (!QAM1024 && $past(
      noise_exp_set
  )));

  a_noise_exp_refuses :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_request && !QAM1024 && noise_exp_set |-> commit_refuse);

  // prior reason
  a_prior_refused :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse |=> commit_err_q[ERR_PRIOR] == $past(
      prior_refused
  ));

  a_prior_refuses :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_request && prior_refused |-> commit_refuse);

  a_prior_in_build :
  assert property (@(posedge clk) disable iff (!chk_rst_n) prior_in_build);

  a_prior_scale_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pending_q.prior_en |-> (pending_q.prior_rm >= RM_W'(128)) && (pending_q.prior_rm <= RM_W'(256))
      && (pending_q.prior_rf != '0) && (pending_q.prior_rf <= RF_W'(LLR_SCALE_W)));

  // PRIOR_FRAME
  if (PRIOR_INPUT) begin : g_prior_frame
    a_prior_frame_set :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        rot_regs_prior_err |=> irq_status_q[IRQ_PRIOR_FRAME]);
  end else begin : g_no_prior_frame
    a_prior_frame_quiet :
    assert property (@(posedge clk) disable iff (!chk_rst_n) !irq_status_q[IRQ_PRIOR_FRAME]);
  end

  a_offered_cfg :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      regs_ingest_cfg == (armed_q ? pending_q : active_q));

  // job id
  a_job_id_step :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      ingest_regs_job_start |=> regs_ingest_job_id == $past(
      regs_ingest_job_id
  ) + 1'b1);

  a_job_id_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !ingest_regs_job_start |=> $stable(
      regs_ingest_job_id
  ));

  // enables and interrupt
  a_ingest_enable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      regs_ingest_enable == (enable_q && configured_q));

  a_rot_enable :
  assert property (@(posedge clk) disable iff (!chk_rst_n) regs_rot_enable == enable_q);

  a_irq :
  assert property (@(posedge clk) disable iff (!chk_rst_n) irq == |(irq_status_q & irq_enable_q));

  c_commit_at_start :
  cover property (@(posedge clk) disable iff (!chk_rst_n) commit_accept && ingest_regs_job_start && armed_q);

  c_q1024_commit :
  cover property (@(posedge clk) disable iff (!chk_rst_n) commit_request && (q1024_used != '0));

  c_layers_above_four :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      commit_request && (shadow_layers > LAYERS_W'(NUM_LAYERS)));

  c_prior_commit :
  cover property (@(posedge clk) disable iff (!chk_rst_n) commit_accept && shadow_prior_en);

  c_prior_refused_scale :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse && shadow_prior_en && (shadow_llr_scale == '0));

  c_prior_frame :
  cover property (@(posedge clk) disable iff (!chk_rst_n) rot_regs_prior_err);

  c_refused_at_start :
  cover property (@(posedge clk) disable iff (!chk_rst_n) commit_refuse && ingest_regs_job_start);

endmodule
