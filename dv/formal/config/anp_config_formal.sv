module anp_config_formal
  import anp_pkg::*;
#(
    parameter int GROUPS_PER_BANK = 2,
    parameter int GSIZE_LIMIT = 2,
    parameter int SYMBOLS_LIMIT = 2,
    parameter int QR_QUEUE = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_chan_tvalid,
    input logic                   s_chan_tlast,
    input logic [    NOISE_W-1:0] chan_noise_in,
    input logic                   chan_last_group_in,
    input logic [     SLOT_W-1:0] chan_slot_in,
    input logic                   regs_ingest_enable,
    input cfg_t                   regs_ingest_cfg,
    input logic [   JOB_ID_W-1:0] regs_ingest_job_id,
    input logic                   qr_ready_in,
    input logic                   qr_write_in,
    input logic                   s_samp_tvalid,
    input logic                   s_samp_tlast,
    input logic [SAMP_USER_W-1:0] s_samp_tuser,
    input logic                   regs_rot_enable,
    input logic                   disp_rot_ready
);

  // ingest
  logic                                        s_chan_tready;
  logic                                        ingest_regs_job_start;
  logic        [     SLOT_W-1:0]               ingest_regs_slot;
  logic                                        ingest_regs_frame_err;
  logic                                        ingest_store_start;
  logic                                        ingest_store_start_bank;
  desc_t                                       ingest_store_desc;
  logic                                        ingest_store_close;
  logic                                        ingest_store_close_bank;
  logic        [   GCOUNT_W-1:0]               ingest_store_groups;
  logic                                        ingest_qr_valid;
  logic                                        qr_ingest_ready;
  cplx16_t                                     ingest_qr_data;
  logic        [            4:0]               ingest_qr_beat;
  logic        [    NOISE_W-1:0]               ingest_qr_noise;
  mtag_t                                       ingest_qr_tag;

  // store
  logic                                        qr_store_valid;
  logic                                        qr_store_bank;
  logic        [    GROUP_W-1:0]               qr_store_group;
  grp_entry_t                                  qr_store_entry;
  grp_entry_t                                  store_rot_rd_entry;
  bank_state_e [  NUM_BANKS-1:0]               store_bank_state;
  desc_t       [  NUM_BANKS-1:0]               store_bank_desc;
  logic        [  NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count;

  // rotation
  logic        [SAMP_DATA_W-1:0]               s_samp_tdata;
  logic                                        s_samp_tready;
  logic                                        rot_regs_frame_err;
  logic                                        rot_regs_job_skip;
  logic                                        rot_store_start;
  logic                                        rot_store_start_bank;
  logic                                        rot_store_free;
  logic                                        rot_store_free_bank;
  logic                                        rot_store_rd_valid;
  logic                                        rot_store_rd_bank;
  logic        [    GROUP_W-1:0]               rot_store_rd_group;
  logic                                        rot_disp_valid;
  vec_t                                        rot_disp_vec;

  anp_chan_ingest u_ingest (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_chan_tdata           ('0),
      .s_chan_tuser           ({chan_slot_in, chan_last_group_in, chan_noise_in}),
      .s_chan_tlast           (s_chan_tlast),
      .s_chan_tvalid          (s_chan_tvalid),
      .s_chan_tready          (s_chan_tready),
      .regs_ingest_enable     (regs_ingest_enable),
      .regs_ingest_cfg        (regs_ingest_cfg),
      .regs_ingest_job_id     (regs_ingest_job_id),
      .ingest_regs_job_start  (ingest_regs_job_start),
      .ingest_regs_slot       (ingest_regs_slot),
      .ingest_regs_frame_err  (ingest_regs_frame_err),
      .store_bank_state       (store_bank_state),
      .ingest_store_start     (ingest_store_start),
      .ingest_store_start_bank(ingest_store_start_bank),
      .ingest_store_desc      (ingest_store_desc),
      .ingest_store_close     (ingest_store_close),
      .ingest_store_close_bank(ingest_store_close_bank),
      .ingest_store_groups    (ingest_store_groups),
      .ingest_qr_valid        (ingest_qr_valid),
      .qr_ingest_ready        (qr_ingest_ready),
      .ingest_qr_data         (ingest_qr_data),
      .ingest_qr_beat         (ingest_qr_beat),
      .ingest_qr_noise        (ingest_qr_noise),
      .ingest_qr_tag          (ingest_qr_tag)
  );

  anp_matrix_store #(
      .GROUPS_PER_BANK(GROUPS_PER_BANK)
  ) u_store (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingest_store_start     (ingest_store_start),
      .ingest_store_start_bank(ingest_store_start_bank),
      .ingest_store_desc      (ingest_store_desc),
      .ingest_store_close     (ingest_store_close),
      .ingest_store_close_bank(ingest_store_close_bank),
      .ingest_store_groups    (ingest_store_groups),
      .qr_store_valid         (qr_store_valid),
      .qr_store_bank          (qr_store_bank),
      .qr_store_group         (qr_store_group),
      .qr_store_entry         (qr_store_entry),
      .rot_store_start        (rot_store_start),
      .rot_store_start_bank   (rot_store_start_bank),
      .rot_store_free         (rot_store_free),
      .rot_store_free_bank    (rot_store_free_bank),
      .rot_store_rd_valid     (rot_store_rd_valid),
      .rot_store_rd_bank      (rot_store_rd_bank),
      .rot_store_rd_group     (rot_store_rd_group),
      .store_rot_rd_entry     (store_rot_rd_entry),
      .store_bank_state       (store_bank_state),
      .store_bank_desc        (store_bank_desc),
      .store_bank_count       (store_bank_count)
  );

  anp_rotate u_rot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_samp_tdata        (s_samp_tdata),
      .s_samp_tuser        (s_samp_tuser),
      .s_samp_tlast        (s_samp_tlast),
      .s_samp_tvalid       (s_samp_tvalid),
      .s_samp_tready       (s_samp_tready),
      .regs_rot_enable     (regs_rot_enable),
      .rot_regs_frame_err  (rot_regs_frame_err),
      .rot_regs_job_skip   (rot_regs_job_skip),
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
      .rot_disp_vec        (rot_disp_vec)
  );

  assign s_samp_tdata = '0;

`ifdef FORMAL
  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end
`endif

  // committed configurations only, with small job sizes
  assume property (@(posedge clk) regs_ingest_cfg.group_size >= GSIZE_W'(1)
      && 32'(regs_ingest_cfg.group_size) <= GSIZE_LIMIT);

  assume property (@(posedge clk) regs_ingest_cfg.subcarriers >= SUBC_W'(1)
      && 32'(regs_ingest_cfg.subcarriers) <= 32'(regs_ingest_cfg.group_size) * GROUPS_PER_BANK);

  assume property (@(posedge clk) regs_ingest_cfg.symbols >= SYMB_W'(1)
      && 32'(regs_ingest_cfg.symbols) <= SYMBOLS_LIMIT);

  // qr unit, one write per group in group order
  localparam int QUEUE_W = $clog2(QR_QUEUE + 1);

  logic [QUEUE_W-1:0] qr_count_q;
  mtag_t [QR_QUEUE-1:0] qr_tag_q;
  logic qr_group_done;
  logic [QUEUE_W-1:0] qr_count_after_write;

  assign qr_ingest_ready = qr_ready_in && (32'(qr_count_q) < QR_QUEUE);
  assign qr_group_done = ingest_qr_valid && qr_ingest_ready && (ingest_qr_beat == 5'd31);
  assign qr_store_valid = (qr_count_q != '0) && qr_write_in;
  assign qr_store_bank = qr_tag_q[0].bank;
  assign qr_store_group = qr_tag_q[0].group;
  assign qr_store_entry = '0;
  assign qr_count_after_write = qr_count_q - QUEUE_W'(qr_store_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_count_q <= '0;
      qr_tag_q   <= '0;
    end else begin
      if (qr_store_valid) begin
        for (int slot = 0; slot < QR_QUEUE - 1; slot++) begin
          qr_tag_q[slot] <= qr_tag_q[slot+1];
        end
      end
      if (qr_group_done) begin
        qr_tag_q[qr_count_after_write] <= ingest_qr_tag;
      end
      qr_count_q <= qr_count_after_write + QUEUE_W'(qr_group_done);
    end
  end

  // descriptor written at each job start, and the bank order on both sides
  desc_t [NUM_BANKS-1:0] start_desc_q;
  bank_state_e [NUM_BANKS-1:0] state_past_q;
  logic fill_bank_q;
  logic read_bank_q;
  logic rot_started_q;
  logic rot_started_bank_q;
  logic skip_free;

  assign skip_free = rot_store_free && (store_bank_state[rot_store_free_bank] == BANK_READY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_desc_q <= '0;
      state_past_q <= {NUM_BANKS{BANK_FREE}};
      fill_bank_q <= 1'b0;
      read_bank_q <= 1'b0;
      rot_started_q <= 1'b0;
      rot_started_bank_q <= 1'b0;
    end else begin
      if (ingest_store_start) begin
        start_desc_q[ingest_store_start_bank] <= ingest_store_desc;
        fill_bank_q <= !fill_bank_q;
      end
      if (rot_store_start || skip_free) begin
        read_bank_q <= !read_bank_q;
      end
      state_past_q <= store_bank_state;
      rot_started_q <= rot_store_start;
      rot_started_bank_q <= rot_store_start_bank;
    end
  end

  // bank transitions
  logic [NUM_BANKS-1:0] step_legal;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      case (state_past_q[bank])
        BANK_FREE: step_legal[bank] = store_bank_state[bank] inside {BANK_FREE, BANK_FILL};
        BANK_FILL: step_legal[bank] = store_bank_state[bank] inside {BANK_FILL, BANK_READY};
        BANK_READY: step_legal[bank] = 1'b1;
        default: step_legal[bank] = store_bank_state[bank] inside {BANK_READ, BANK_FREE};
      endcase
    end
  end

  // descriptors held while the bank is owned
  logic [NUM_BANKS-1:0] desc_held;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      desc_held[bank] = (store_bank_state[bank] == BANK_FREE)
          || (store_bank_desc[bank] == start_desc_q[bank]);
    end
  end

  // properties
  a_start_on_free :
  assert property (@(posedge clk) !rst_n || !ingest_store_start
      || store_bank_state[ingest_store_start_bank] == BANK_FREE);

  a_start_alternates :
  assert property (@(posedge clk) !rst_n || !ingest_store_start
      || ingest_store_start_bank == fill_bank_q);

  a_desc_held :
  assert property (@(posedge clk) !rst_n || desc_held == '1);

`ifndef UNBOUNDED_SET
  // these four are checked by the bounded task only, the induction does not close
  a_write_on_fill :
  assert property (@(posedge clk) !rst_n || !qr_store_valid
      || store_bank_state[qr_store_bank] == BANK_FILL);
`endif

  a_close_on_fill :
  assert property (@(posedge clk) !rst_n || !ingest_store_close
      || store_bank_state[ingest_store_close_bank] == BANK_FILL);

`ifndef UNBOUNDED_SET
  a_read_on_read :
  assert property (@(posedge clk) !rst_n || !rot_store_rd_valid
      || store_bank_state[rot_store_rd_bank] == BANK_READ);
`endif

  a_rot_start_on_ready :
  assert property (@(posedge clk) !rst_n || !rot_store_start
      || store_bank_state[rot_store_start_bank] == BANK_READY);

`ifndef UNBOUNDED_SET
  a_rot_start_alternates :
  assert property (@(posedge clk) !rst_n || !(rot_store_start || skip_free)
      || (rot_store_start ? rot_store_start_bank : rot_store_free_bank) == read_bank_q);
`endif

  a_rot_start_desc :
  assert property (@(posedge clk) !rst_n || !rot_store_start
      || store_bank_desc[rot_store_start_bank] == start_desc_q[rot_store_start_bank]);

  a_rot_job_desc :
  assert property (@(posedge clk) !rst_n || !rot_started_q
      || u_rot.job_desc_q == start_desc_q[rot_started_bank_q]);

`ifndef UNBOUNDED_SET
  a_free_owned :
  assert property (@(posedge clk) !rst_n || !rot_store_free
      || store_bank_state[rot_store_free_bank] inside {BANK_READY, BANK_READ});
`endif

  a_step_legal :
  assert property (@(posedge clk) !rst_n || step_legal == '1);

  // reachability
  c_second_round :
  cover property (@(posedge clk) rst_n && rot_store_start && rot_store_start_bank
      && store_bank_state[0] == BANK_FILL);

endmodule
