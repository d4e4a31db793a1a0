module anp_matrix_store_chk
  import anp_pkg::*;
#(
    parameter int GROUPS_PER_BANK = GROUPS_PER_BANK_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter int LAYERS_MAX = LAYERS_MAX_DEF
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      ingest_store_start,
    input logic                                      ingest_store_start_bank,
    input desc_t                                     ingest_store_desc,
    input logic                                      ingest_store_close,
    input logic                                      ingest_store_close_bank,
    input logic        [ GCOUNT_W-1:0]               ingest_store_groups,
    input logic                                      qr_store_valid,
    input logic                                      qr_store_bank,
    input logic        [  GROUP_W-1:0]               qr_store_group,
    input grp_entry_t                                qr_store_entry,
    input logic                                      rot_store_start,
    input logic                                      rot_store_start_bank,
    input logic                                      rot_store_free,
    input logic                                      rot_store_free_bank,
    input logic                                      rot_store_rd_valid,
    input logic                                      rot_store_rd_bank,
    input logic        [  GROUP_W-1:0]               rot_store_rd_group,
    input grp_entry_t                                store_rot_rd_entry,
    input bank_state_e [NUM_BANKS-1:0]               store_bank_state,
    input desc_t       [NUM_BANKS-1:0]               store_bank_desc,
    input logic        [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!chk_rst_n);

  // known controls
  a_controls_known :
  assert property (!$isunknown(
      {
        ingest_store_start,
        ingest_store_close,
        qr_store_valid,
        rot_store_start,
        rot_store_free,
        rot_store_rd_valid
      }
  ));

  a_outputs_known :
  assert property (!$isunknown({store_bank_state, store_bank_desc, store_bank_count}));

  a_write_known :
  assert property (qr_store_valid |-> !$isunknown({qr_store_bank, qr_store_group, qr_store_entry}));

  // ownership
  a_start_on_free :
  assert property (ingest_store_start |-> store_bank_state[ingest_store_start_bank] == BANK_FREE);

  a_close_on_fill :
  assert property (ingest_store_close |-> store_bank_state[ingest_store_close_bank] == BANK_FILL);

  a_write_on_fill :
  assert property (qr_store_valid |-> store_bank_state[qr_store_bank] == BANK_FILL);

  a_write_in_range :
  assert property (qr_store_valid |-> 32'(qr_store_group) < GROUPS_PER_BANK);

  a_read_on_read :
  assert property (rot_store_rd_valid |-> store_bank_state[rot_store_rd_bank] == BANK_READ);

  a_rot_start_on_ready :
  assert property (rot_store_start |-> store_bank_state[rot_store_start_bank] == BANK_READY);

  a_free_on_ready_or_read :
  assert property (rot_store_free |->
      store_bank_state[rot_store_free_bank] inside {BANK_READY, BANK_READ});

  // read data is registered, so the entry changes only two cycles after a read
  a_entry_held :
  assert property (!$past(
      rot_store_rd_valid, 2
  ) |-> store_rot_rd_entry === $past(
      store_rot_rd_entry
  ));

  a_no_write_and_read :
  assert property (qr_store_valid && rot_store_rd_valid |-> qr_store_bank != rot_store_rd_bank);

  // fields of the 1024-QAM build read as zero in the others, ped_unit also with priors
  if (!QAM1024) begin : g_no_qam1024
    if (!PRIOR_INPUT) begin : g_no_unit
      a_entry_no_ped_unit :
      assert property (store_rot_rd_entry.ped_unit == '0);
    end

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      a_desc_no_noise_exp :
      assert property (store_bank_desc[bank].cfg.noise_exp == '0);

      for (genvar layer = 0; layer < NUM_LAYERS_MAX; layer++) begin : g_layer
        a_desc_no_qam1024 :
        assert property (store_bank_desc[bank].cfg.modulation[layer] != MOD_QAM1024);
      end
    end
  end

  // prior fields read as zero in a build without priors
  if (!PRIOR_INPUT) begin : g_no_prior
    a_entry_no_prior :
    assert property (store_rot_rd_entry.ped_down == '0 && store_rot_rd_entry.prior_wm == '0);

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      a_desc_no_prior :
      assert property (!store_bank_desc[bank].cfg.prior_en && store_bank_desc[bank].cfg.prior_rm == '0
          && store_bank_desc[bank].cfg.prior_rf == '0);
    end
  end

  // fields past the build read as zero
  for (genvar step = LAYERS_MAX; step < NUM_LAYERS_MAX; step++) begin : g_step
    a_entry_step_zero :
    assert property (store_rot_rd_entry.qh[step] == '0 && store_rot_rd_entry.r_diag[step] == '0 &&
        store_rot_rd_entry.perm[step] == '0 && store_rot_rd_entry.beta[step] == '0 &&
        store_rot_rd_entry.rho[step] == '0);
  end

  for (genvar index = offdiag_count(LAYERS_MAX); index < NUM_OFFDIAG_MAX; index++) begin : g_offdiag
    a_entry_offdiag_zero :
    assert property (store_rot_rd_entry.r_off[index] == '0);
  end

  if (LAYERS_MAX <= NUM_LAYERS) begin : g_four_layers
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      a_desc_four_layers :
      assert property (!store_bank_desc[bank].cfg.layers[LAYERS_W-1]);

      for (genvar layer = NUM_LAYERS; layer < NUM_LAYERS_MAX; layer++) begin : g_layer
        a_desc_layer_zero :
        assert property (store_bank_desc[bank].cfg.modulation[layer] == MOD_QPSK);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_legal_transition :
    assert property (store_bank_state[bank] != $past(
        store_bank_state[bank]
    ) |-> ($past(
        store_bank_state[bank]
    ) == BANK_FREE && store_bank_state[bank] == BANK_FILL) || ($past(
        store_bank_state[bank]
    ) == BANK_FILL && store_bank_state[bank] == BANK_READY) || ($past(
        store_bank_state[bank]
    ) == BANK_READY && store_bank_state[bank] inside {BANK_READ, BANK_FREE}) || ($past(
        store_bank_state[bank]
    ) == BANK_READ && store_bank_state[bank] == BANK_FREE));

    a_count_bounded :
    assert property (32'(store_bank_count[bank]) <= GROUPS_PER_BANK);

    a_count_frozen :
    assert property (store_bank_state[bank] inside {BANK_READY, BANK_READ} |=>
        store_bank_state[bank] == BANK_FREE || $stable(
        store_bank_count[bank]
    ));
  end

endmodule
