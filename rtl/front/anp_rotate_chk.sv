module anp_rotate_chk
  import anp_pkg::*;
#(
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int LAYERS_MAX = LAYERS_MAX_DEF
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [SAMP_DATA_W-1:0]               s_samp_tdata,
    input logic        [SAMP_USER_W-1:0]               s_samp_tuser,
    input logic                                        s_samp_tlast,
    input logic                                        s_samp_tvalid,
    input logic                                        s_samp_tready,
    input logic                                        regs_rot_enable,
    input logic                                        rot_samp_enable,
    input logic                                        rot_regs_frame_err,
    input logic                                        rot_regs_job_skip,
    input bank_state_e [  NUM_BANKS-1:0]               store_bank_state,
    input desc_t       [  NUM_BANKS-1:0]               store_bank_desc,
    input logic        [  NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count,
    input logic                                        rot_store_start,
    input logic                                        rot_store_start_bank,
    input logic                                        rot_store_free,
    input logic                                        rot_store_free_bank,
    input logic                                        rot_store_rd_valid,
    input logic                                        rot_store_rd_bank,
    input logic        [    GROUP_W-1:0]               rot_store_rd_group,
    input grp_entry_t                                  store_rot_rd_entry,
    input logic                                        rot_disp_valid,
    input logic                                        disp_rot_ready,
    input vec_t                                        rot_disp_vec,
    input logic                                        job_open_q,
    input logic                                        job_slot_match,
    input logic                                        issued_q,
    input logic                                        fetch_q,
    input logic                                        job_end,
    input logic                                        next_bank_q
);

  localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX);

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
    assert property (rot_disp_valid |-> rot_disp_vec.ctx.ped_unit == '0);
  end

  // store use
  a_ready_needs_enable :
  assert property (!regs_rot_enable |-> !s_samp_tready);

  a_stage_needs_enable :
  assert property (rot_samp_enable |-> regs_rot_enable);

  // with the stage enabled, a beat of the open job waits only behind the previous issue or a fetch
  a_stage_enable_takes :
  assert property (rot_samp_enable && job_open_q && s_samp_tvalid && job_slot_match && !issued_q
      && !fetch_q |-> s_samp_tready);

  // the first RE of a job waits for the fetch of its entry
  a_fetch_after_start :
  assert property (rot_store_start |=> fetch_q && !s_samp_tready);

  // the RE that ends a job lowers the stage's ready unless the next bank is READY
  a_end_holds_stage :
  assert property (job_end && (store_bank_state[next_bank_q] != BANK_READY) |-> !rot_samp_enable);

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

endmodule
