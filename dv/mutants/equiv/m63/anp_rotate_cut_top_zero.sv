module anp_rotate_cut_top_zero
  import anp_pkg::*;
#(
    parameter  bit QAM1024      = 1'b0,
    parameter  int LAYERS_MAX   = 4,
    parameter  bit PRIOR_INPUT  = 1'b0,
    localparam int PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W_DEF)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic        [SAMP_DATA_W-1:0]               s_samp_tdata,
    input logic        [SAMP_USER_W-1:0]               s_samp_tuser,
    input logic                                        s_samp_tlast,
    input logic                                        s_samp_tvalid,
    input logic        [PRIOR_DATA_W-1:0]              s_prior_tdata,
    input logic        [SAMP_USER_W-1:0]               s_prior_tuser,
    input logic                                        s_prior_tlast,
    input logic                                        s_prior_tvalid,
    input logic                                        regs_rot_enable,
    input bank_state_e [  NUM_BANKS-1:0]               store_bank_state,
    input desc_t       [  NUM_BANKS-1:0]               store_bank_desc,
    input logic        [  NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count,
    input grp_entry_t                                  store_rot_rd_entry,
    input logic                                        disp_rot_ready
);

  // reset in the first cycle, free after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started || !rst_n);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic                 s_samp_tready;
  logic                 s_prior_tready;
  logic                 rot_samp_enable;
  logic                 rot_prior_enable;
  logic                 rot_regs_frame_err;
  logic                 rot_regs_job_skip;
  logic                 rot_regs_prior_err;
  logic                 rot_store_start;
  logic                 rot_store_start_bank;
  logic                 rot_store_free;
  logic                 rot_store_free_bank;
  logic                 rot_store_rd_valid;
  logic                 rot_store_rd_bank;
  logic [  GROUP_W-1:0] rot_store_rd_group;
  logic                 rot_disp_valid;
  vec_t                 rot_disp_vec;
  dprior_t              rot_disp_prior;
  pcode_t               rot_disp_code;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_rotate_mutant #(
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_samp_tdata        (s_samp_tdata),
      .s_samp_tuser        (s_samp_tuser),
      .s_samp_tlast        (s_samp_tlast),
      .s_samp_tvalid       (s_samp_tvalid),
      .s_samp_tready       (s_samp_tready),
      .samp_rot_behind     (1'b0),
      .s_prior_tdata       (s_prior_tdata),
      .s_prior_tuser       (s_prior_tuser),
      .s_prior_tlast       (s_prior_tlast),
      .s_prior_tvalid      (s_prior_tvalid),
      .s_prior_tready      (s_prior_tready),
      .regs_rot_enable     (regs_rot_enable),
      .rot_samp_enable     (rot_samp_enable),
      .rot_prior_enable    (rot_prior_enable),
      .rot_regs_frame_err  (rot_regs_frame_err),
      .rot_regs_job_skip   (rot_regs_job_skip),
      .rot_regs_prior_err  (rot_regs_prior_err),
      .store_bank_state    (store_bank_state),
      .store_bank_desc     (store_bank_desc),
      .store_bank_count    (store_bank_count),
      .rot_store_start     (rot_store_start),
      .rot_store_start_bank(rot_store_start_bank),
      .rot_store_free      (rot_store_free),
      .rot_store_free_bank (rot_store_free_bank),
      .rot_store_rd_valid  (rot_store_rd_valid),
      .rot_store_rd_bank   (rot_store_rd_bank),
      .rot_store_rd_group  (rot_store_rd_group),
      .store_rot_rd_entry  (store_rot_rd_entry),
      .rot_disp_valid      (rot_disp_valid),
      .disp_rot_ready      (disp_rot_ready),
      .rot_disp_vec        (rot_disp_vec),
      .rot_disp_prior      (rot_disp_prior),
      .rot_disp_code       (rot_disp_code)
  );

  // the original leaves z[layers] at zero. The mutant also fills it, from the product row of
  // the last step, which the multiplier forms from the zero rows of Q past the job's layers
  for (genvar index = 0; index < LAYERS_MAX; index++) begin : g_slot
    a_slot_zero :
    assert property (@(posedge clk) !rst_n || !rot_disp_valid
        || rot_disp_vec.ctx.layers != LAYERS_W'(index) || rot_disp_vec.z[index] == '0);
  end

endmodule

// queue order of the rotation unit: each result joins the context pushed with its issue, and a
// job of fewer layers than the build leaves the last row of its result at zero
module anp_rotate_queue_order #(
    parameter int LAYERS_MAX = 4,
    parameter int LAYERS_WIDTH = 3,
    parameter int Z_ROW_W = 1,
    parameter int CTX_W = 1,
    parameter int LAYERS_LSB = 0,
    parameter int DEPTH = 6,
    parameter int PTR_W = 3,
    parameter int COUNT_W = 3
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 issue,
    input logic                                 issued_q,
    input logic                                 second_q,
    input logic [LAYERS_WIDTH-1:0]              job_layers,
    input logic                                 qh_last_zero,
    input logic                                 mult_rot_valid,
    input logic [Z_ROW_W-1:0]                   mult_rot_last,
    input logic [DEPTH-1:0][CTX_W-1:0]          ctx_entry,
    input logic [PTR_W-1:0]                     ctx_write_ptr,
    input logic [PTR_W-1:0]                     ctx_read_ptr,
    input logic [COUNT_W-1:0]                   ctx_count,
    input logic [DEPTH-1:0][LAYERS_MAX*Z_ROW_W-1:0] z_entry,
    input logic [PTR_W-1:0]                     z_write_ptr,
    input logic [PTR_W-1:0]                     z_read_ptr,
    input logic [COUNT_W-1:0]                   z_count
);

  // second phases in the multiplier, and those whose last row of Q was zero
  logic [5:0] stage_second_q;
  logic [5:0] stage_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_second_q <= '0;
      stage_zero_q   <= '0;
    end else begin
      stage_second_q <= {stage_second_q[4:0], second_q};
      stage_zero_q   <= {stage_zero_q[4:0], second_q && qh_last_zero};
    end
  end

  // the cut multiplier answers as its own proof shows, six cycles after each second phase, with
  // a zero last row where the last row of Q was zero
  always_comb begin
    assume (!rst_n || mult_rot_valid == stage_second_q[5]);
    assume (!rst_n || !(mult_rot_valid && stage_zero_q[5]) || mult_rot_last == '0);
  end

  // layer count of each context entry, and the last row of each result
  logic [DEPTH-1:0][LAYERS_WIDTH-1:0] entry_layers;
  logic [DEPTH-1:0][Z_ROW_W-1:0] entry_last;

  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    assign entry_layers[index] = ctx_entry[index][LAYERS_LSB+:LAYERS_WIDTH];
    assign entry_last[index] = z_entry[index][(LAYERS_MAX-1)*Z_ROW_W+:Z_ROW_W];
  end

  function automatic logic [PTR_W-1:0] wrap(input int value);
    return PTR_W'(value % DEPTH);
  endfunction

  // results in flight, and the rank of each stage among them, oldest first
  int in_flight;
  int rank[6];

  always_comb begin
    in_flight = int'(second_q);
    for (int stage = 0; stage < 6; stage++) begin
      in_flight += int'(stage_second_q[stage]);
    end
    for (int stage = 0; stage < 6; stage++) begin
      rank[stage] = 0;
      for (int later = stage + 1; later < 6; later++) begin
        rank[stage] += int'(stage_second_q[later]);
      end
    end
  end

  // queue state
  a_ptr_range :
  assert property (@(posedge clk) !rst_n || (ctx_write_ptr < PTR_W'(DEPTH)
      && ctx_read_ptr < PTR_W'(DEPTH) && z_write_ptr < PTR_W'(DEPTH)
      && z_read_ptr < PTR_W'(DEPTH)));

  a_count_range :
  assert property (@(posedge clk) !rst_n
      || (ctx_count <= COUNT_W'(DEPTH) && z_count <= COUNT_W'(DEPTH)));

  a_ctx_pointers :
  assert property (@(posedge clk) !rst_n
      || ctx_write_ptr == wrap(int'(ctx_read_ptr) + int'(ctx_count)));

  a_z_pointers :
  assert property (@(posedge clk) !rst_n
      || z_write_ptr == wrap(int'(z_read_ptr) + int'(z_count)));

  a_read_together :
  assert property (@(posedge clk) !rst_n || ctx_read_ptr == z_read_ptr);

  a_in_flight :
  assert property (@(posedge clk) !rst_n || int'(ctx_count) == int'(z_count) + in_flight);

  a_one_phase :
  assert property (@(posedge clk) !rst_n || !(issued_q && second_q));

  a_issue_gap :
  assert property (@(posedge clk) !rst_n || !(issue && issued_q));

  a_issued_room :
  assert property (@(posedge clk) !rst_n || !issued_q || ctx_count < COUNT_W'(DEPTH));

  // the context of the second phase entering the multiplier
  a_second_layers :
  assert property (@(posedge clk) !rst_n || !second_q
      || entry_layers[wrap(int'(z_write_ptr) + in_flight - 1)] == job_layers);

  // each second phase in the multiplier
  for (genvar stage = 0; stage < 6; stage++) begin : g_stage
    a_stage_zero :
    assert property (@(posedge clk) !rst_n || !stage_second_q[stage]
        || entry_layers[wrap(int'(z_write_ptr) + rank[stage])] >= LAYERS_WIDTH'(LAYERS_MAX)
        || stage_zero_q[stage]);
  end

  // each result in the queue
  for (genvar offset = 0; offset < DEPTH; offset++) begin : g_queued
    a_queued_zero :
    assert property (@(posedge clk) !rst_n || COUNT_W'(offset) >= z_count
        || entry_layers[wrap(int'(z_read_ptr) + offset)] >= LAYERS_WIDTH'(LAYERS_MAX)
        || entry_last[wrap(int'(z_read_ptr) + offset)] == '0);
  end

endmodule

bind anp_rotate_mutant anp_rotate_queue_order #(
    .LAYERS_MAX  (LAYERS_MAX),
    .LAYERS_WIDTH(LAYERS_WIDTH),
    .Z_ROW_W     (2 * Z_WIDTH),
    .CTX_W       ($bits(ctx_entry_t)),
    .LAYERS_LSB  ($bits(rot_ctx_t) - K_W - LAYERS_WIDTH),
    .DEPTH       (FIFO_DEPTH),
    .PTR_W       ($clog2(FIFO_DEPTH)),
    .COUNT_W     (COUNT_W)
) u_queue_order (
    .clk           (clk),
    .rst_n         (rst_n),
    .issue         (issue),
    .issued_q      (issued_q),
    .second_q      (second_q),
    .job_layers    (job_s1.layers),
    .qh_last_zero  (mult_qh[LAYERS_MAX/2-1] == '0),
    .mult_rot_valid(mult_rot_valid),
    .mult_rot_last (mult_rot_z[LAYERS_MAX-1]),
    .ctx_entry     (u_ctx_fifo.entry_q),
    .ctx_write_ptr (u_ctx_fifo.write_ptr_q),
    .ctx_read_ptr  (u_ctx_fifo.read_ptr_q),
    .ctx_count     (u_ctx_fifo.count_q),
    .z_entry       (u_z_fifo.entry_q),
    .z_write_ptr   (u_z_fifo.write_ptr_q),
    .z_read_ptr    (u_z_fifo.read_ptr_q),
    .z_count       (u_z_fifo.count_q)
);
