module anp_config_formal
  import anp_pkg::*;
#(
    parameter int GROUPS_PER_BANK = 2,
    parameter int GSIZE_LIMIT = 2,
    parameter int SYMBOLS_LIMIT = 2,
    parameter int QR_QUEUE = 2,
    parameter int PROOF = 0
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

  // port framing and ingest
  logic                                        s_chan_tready;
  logic                                        frame_regs_job_start;
  logic        [     SLOT_W-1:0]               frame_regs_slot;
  chan_mark_t                                  frame_ingest_mark;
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
  logic        [            5:0]               ingest_qr_beat;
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

  // property sets: every one, those across both sides, the read side with a
  // free ingest, and the fill side with a free rotation unit
  localparam int PROOF_ALL = 0;
  localparam int PROOF_BOTH = 1;
  localparam int PROOF_READ = 2;
  localparam int PROOF_FILL = 3;
  localparam bit FREE_INGEST = PROOF == PROOF_READ;
  localparam bit FREE_ROTATION = PROOF == PROOF_FILL;

  // the framing unit feeds the ingest directly, as if the input stage held no beat
  anp_chan_ingest_frame u_frame (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_frame_valid      (s_chan_tvalid && s_chan_tready),
      .port_frame_last_group (chan_last_group_in),
      .port_frame_slot       (chan_slot_in),
      .port_frame_last       (s_chan_tlast),
      .regs_frame_group_size (regs_ingest_cfg.group_size),
      .regs_frame_subcarriers(regs_ingest_cfg.subcarriers),
      .frame_regs_job_start  (frame_regs_job_start),
      .frame_regs_slot       (frame_regs_slot),
      .frame_ingest_mark     (frame_ingest_mark)
  );

  anp_chan_ingest u_ingest (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_chan_tdata           ('0),
      .s_chan_noise           (chan_noise_in),
      .s_chan_slot            (chan_slot_in),
      .s_chan_tvalid          (s_chan_tvalid),
      .s_chan_tready          (s_chan_tready),
      .frame_ingest_mark      (frame_ingest_mark),
      .frame_ingest_cfg       (regs_ingest_cfg),
      .frame_ingest_job_id    (regs_ingest_job_id),
      .regs_ingest_enable     (regs_ingest_enable),
      .ingest_chan_enable     (),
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

  // store inputs, from the units or, in the proof of one side, left undriven
  // for the solver. The store ignores a start on a bank that is not free, a
  // close or a write on one that is not filling, and a rotation start or free
  // on one that is not ready or being read, so a free side cannot reach the
  // banks that the other side holds.
  desc_t                free_desc;
  logic  [GCOUNT_W-1:0] free_groups;
  logic  [ GROUP_W-1:0] free_group;
  logic  [         5:0] free_strobe;
  logic  [         5:0] free_bank;
  logic                 env_ingest_start;
  logic                 env_ingest_start_bank;
  desc_t                env_ingest_desc;
  logic                 env_ingest_close;
  logic                 env_ingest_close_bank;
  logic  [GCOUNT_W-1:0] env_ingest_groups;
  logic                 env_qr_valid;
  logic                 env_qr_bank;
  logic  [ GROUP_W-1:0] env_qr_group;
  logic                 env_rot_start;
  logic                 env_rot_start_bank;
  logic                 env_rot_free;
  logic                 env_rot_free_bank;
  logic                 env_rot_rd_valid;
  logic                 env_rot_rd_bank;
  logic  [ GROUP_W-1:0] env_rot_rd_group;

  assign env_ingest_start      = FREE_INGEST ? free_strobe[0] : ingest_store_start;
  assign env_ingest_start_bank = FREE_INGEST ? free_bank[0] : ingest_store_start_bank;
  assign env_ingest_desc       = FREE_INGEST ? free_desc : ingest_store_desc;
  assign env_ingest_close      = FREE_INGEST ? free_strobe[1] : ingest_store_close;
  assign env_ingest_close_bank = FREE_INGEST ? free_bank[1] : ingest_store_close_bank;
  assign env_ingest_groups     = FREE_INGEST ? free_groups : ingest_store_groups;
  assign env_qr_valid          = FREE_INGEST ? free_strobe[2] : qr_store_valid;
  assign env_qr_bank           = FREE_INGEST ? free_bank[2] : qr_store_bank;
  assign env_qr_group          = FREE_INGEST ? free_group : qr_store_group;
  assign env_rot_start         = FREE_ROTATION ? free_strobe[3] : rot_store_start;
  assign env_rot_start_bank    = FREE_ROTATION ? free_bank[3] : rot_store_start_bank;
  assign env_rot_free          = FREE_ROTATION ? free_strobe[4] : rot_store_free;
  assign env_rot_free_bank     = FREE_ROTATION ? free_bank[4] : rot_store_free_bank;
  assign env_rot_rd_valid      = FREE_ROTATION ? free_strobe[5] : rot_store_rd_valid;
  assign env_rot_rd_bank       = FREE_ROTATION ? free_bank[5] : rot_store_rd_bank;
  assign env_rot_rd_group      = FREE_ROTATION ? free_group : rot_store_rd_group;

  anp_matrix_store #(
      .GROUPS_PER_BANK(GROUPS_PER_BANK)
  ) u_store (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingest_store_start     (env_ingest_start),
      .ingest_store_start_bank(env_ingest_start_bank),
      .ingest_store_desc      (env_ingest_desc),
      .ingest_store_close     (env_ingest_close),
      .ingest_store_close_bank(env_ingest_close_bank),
      .ingest_store_groups    (env_ingest_groups),
      .qr_store_valid         (env_qr_valid),
      .qr_store_bank          (env_qr_bank),
      .qr_store_group         (env_qr_group),
      .qr_store_entry         (qr_store_entry),
      .rot_store_start        (env_rot_start),
      .rot_store_start_bank   (env_rot_start_bank),
      .rot_store_free         (env_rot_free),
      .rot_store_free_bank    (env_rot_free_bank),
      .rot_store_rd_valid     (env_rot_rd_valid),
      .rot_store_rd_bank      (env_rot_rd_bank),
      .rot_store_rd_group     (env_rot_rd_group),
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
      .samp_rot_behind     (1'b0),
      .s_prior_tdata       ('0),
      .s_prior_tuser       ('0),
      .s_prior_tlast       (1'b0),
      .s_prior_tvalid      (1'b0),
      .s_prior_tready      (),
      .rot_prior_enable    (),
      .rot_regs_prior_err  (),
      .rot_disp_prior      (),
      .rot_disp_code       (),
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

  // the register file's cfg in a build without 1024-QAM, whose descriptors the store keeps
  // without noise_exp and the top modulation bit
  assume property (@(posedge clk) regs_ingest_cfg.noise_exp == '0);

  // and without the a-priori input, whose prior fields the store does not keep
  assume property (@(posedge clk) !regs_ingest_cfg.prior_en && regs_ingest_cfg.prior_rm == '0
      && regs_ingest_cfg.prior_rf == '0);

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer_mod
    assume property (@(posedge clk) regs_ingest_cfg.modulation[layer] inside
        {MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM256});
  end

  // and of the default build, which keeps 4 layers
  assume property (@(posedge clk) !regs_ingest_cfg.layers[LAYERS_W-1]);

  for (genvar layer = NUM_LAYERS; layer < NUM_LAYERS_MAX; layer++) begin : g_layer_upper
    assume property (@(posedge clk) regs_ingest_cfg.modulation[layer] == MOD_QPSK);
  end

  // qr unit, one write per group in group order
  localparam int QUEUE_W = $clog2(QR_QUEUE + 1);

  logic [QUEUE_W-1:0] qr_count_q;
  mtag_t [QR_QUEUE-1:0] qr_tag_q;
  logic qr_group_done;
  logic [QUEUE_W-1:0] qr_count_after_write;

  assign qr_ingest_ready = qr_ready_in && (32'(qr_count_q) < QR_QUEUE);
  assign qr_group_done = ingest_qr_valid && qr_ingest_ready && (ingest_qr_beat == 6'd31);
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

  // groups of each bank taken by the qr unit since its job start, and those
  // still in the qr queue
  logic [NUM_BANKS-1:0][GCOUNT_W-1:0] taken_q;
  logic [NUM_BANKS-1:0][ QUEUE_W-1:0] queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (ingest_store_start && ingest_store_start_bank == bank[0]) begin
          taken_q[bank] <= '0;
        end else if (qr_group_done && ingest_qr_tag.bank == bank[0]) begin
          taken_q[bank] <= taken_q[bank] + GCOUNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      queued[bank] = '0;
      for (int slot = 0; slot < QR_QUEUE; slot++) begin
        queued[bank] += QUEUE_W'(QUEUE_W'(slot) < qr_count_q && qr_tag_q[slot].bank == bank[0]);
      end
    end
  end

  // rotation jobs that have ended and still hold their bank
  logic                 rot_open_past_q;
  logic [NUM_BANKS-1:0] rot_done_q;
  logic [NUM_BANKS-1:0] rot_done;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      rot_done[bank] = rot_done_q[bank]
          || rot_open_past_q && !u_rot.job_open_q && u_rot.job_bank_q == bank[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_open_past_q <= 1'b0;
      rot_done_q <= '0;
    end else begin
      rot_open_past_q <= u_rot.job_open_q;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        rot_done_q[bank] <= rot_done[bank] && !(rot_store_free && rot_store_free_bank == bank[0]);
      end
    end
  end

  // store state behind the bank state
  logic [NUM_BANKS-1:0]               bank_closed;
  logic [NUM_BANKS-1:0][GCOUNT_W-1:0] bank_groups;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_store_view
    assign bank_closed[bank] = u_store.g_bank[bank].closed_q;
    assign bank_groups[bank] = u_store.g_bank[bank].groups_q;
  end

  // group ends of each bank in the ingest output skid. The counts are compared
  // modulo the group index width, in which the ingest counts as well, so that
  // the proof needs no bound on the group index.
  localparam int TAG_W = $bits(mtag_t);

  logic [NUM_BANKS-1:0][1:0] skid_ends;
  logic [NUM_BANKS-1:0][GROUP_W-1:0] groups_sent;
  logic [4:0] skid_beat;
  logic skid_bank;

  assign skid_beat = u_ingest.u_out_skid.skid_data_q[TAG_W+NOISE_W+:5];
  assign skid_bank = u_ingest.u_out_skid.skid_data_q[TAG_W-1];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      skid_ends[bank] = 2'(ingest_qr_valid && ingest_qr_beat == 6'd31
          && ingest_qr_tag.bank == bank[0])
          + 2'(u_ingest.u_out_skid.skid_valid_q && skid_beat == 5'd31 && skid_bank == bank[0]);
      if (u_ingest.job_open_q && u_ingest.job_bank_q == bank[0]) begin
        groups_sent[bank] = u_ingest.group_q;
      end else if (ingest_store_close && ingest_store_close_bank == bank[0]) begin
        groups_sent[bank] = GROUP_W'(ingest_store_groups);
      end else begin
        groups_sent[bank] = GROUP_W'(bank_groups[bank]);
      end
    end
  end

  // owner of each bank on the fill and the read side
  logic [NUM_BANKS-1:0] fill_owned;
  logic [NUM_BANKS-1:0] tags_owned;
  logic [NUM_BANKS-1:0] read_owned;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic ingest_here;
      logic close_here;
      logic rot_here;
      ingest_here = u_ingest.job_open_q && u_ingest.job_bank_q == bank[0];
      close_here = ingest_store_close && ingest_store_close_bank == bank[0];
      rot_here = u_rot.job_open_q && u_rot.job_bank_q == bank[0];

      // a filling bank is owned by the open job or by its pending close
      if (store_bank_state[bank] == BANK_FILL && !bank_closed[bank]) begin
        fill_owned[bank] = ingest_here != close_here;
      end else begin
        fill_owned[bank] = !ingest_here && !close_here;
      end

      // every taken group of a filling bank is written or queued
      if (store_bank_state[bank] == BANK_FILL) begin
        tags_owned[bank] = GROUP_W'(store_bank_count[bank] + GCOUNT_W'(queued[bank]))
            == GROUP_W'(taken_q[bank]);
      end else begin
        tags_owned[bank] = queued[bank] == '0;
      end

      // a bank being read is owned by the open job or by its last vector
      if (store_bank_state[bank] == BANK_READ) begin
        read_owned[bank] = rot_here != rot_done[bank];
      end else begin
        read_owned[bank] = !rot_here && !rot_done[bank];
      end
    end
  end

  // properties
  if (PROOF == PROOF_ALL || PROOF == PROOF_BOTH) begin : g_both
    a_start_on_free :
    assert property (@(posedge clk) !rst_n || !ingest_store_start
        || store_bank_state[ingest_store_start_bank] == BANK_FREE);

    a_start_alternates :
    assert property (@(posedge clk) !rst_n || !ingest_store_start
        || ingest_store_start_bank == fill_bank_q);

    a_desc_held :
    assert property (@(posedge clk) !rst_n || desc_held == '1);

    a_close_on_fill :
    assert property (@(posedge clk) !rst_n || !ingest_store_close
        || store_bank_state[ingest_store_close_bank] == BANK_FILL);

    a_rot_start_on_ready :
    assert property (@(posedge clk) !rst_n || !rot_store_start
        || store_bank_state[rot_store_start_bank] == BANK_READY);

    a_rot_start_desc :
    assert property (@(posedge clk) !rst_n || !rot_store_start
        || store_bank_desc[rot_store_start_bank] == start_desc_q[rot_store_start_bank]);

    a_rot_job_desc :
    assert property (@(posedge clk) !rst_n || !rot_started_q
        || u_rot.job_desc_q == start_desc_q[rot_started_bank_q]);

    a_step_legal :
    assert property (@(posedge clk) !rst_n || step_legal == '1);
  end

  if (PROOF == PROOF_ALL || PROOF == PROOF_FILL) begin : g_fill
    a_write_on_fill :
    assert property (@(posedge clk) !rst_n || !qr_store_valid
        || store_bank_state[qr_store_bank] == BANK_FILL);

    a_fill_bank_next :
    assert property (@(posedge clk) !rst_n || fill_bank_q == u_ingest.next_bank_q);

    a_fill_owned :
    assert property (@(posedge clk) !rst_n || fill_owned == '1);

    a_tags_owned :
    assert property (@(posedge clk) !rst_n || tags_owned == '1);

    a_groups_sent :
    assert property (@(posedge clk) !rst_n || (store_bank_state[0] == BANK_FILL
        ? GROUP_W'(taken_q[0] + GCOUNT_W'(skid_ends[0])) == groups_sent[0] : skid_ends[0] == '0)
        && (store_bank_state[1] == BANK_FILL
        ? GROUP_W'(taken_q[1] + GCOUNT_W'(skid_ends[1])) == groups_sent[1] : skid_ends[1] == '0));

    a_qr_queue :
    assert property (@(posedge clk) !rst_n || 32'(qr_count_q) <= QR_QUEUE);

    a_skid_order :
    assert property (@(posedge clk) !rst_n || !u_ingest.u_out_skid.skid_valid_q
        || u_ingest.u_out_skid.out_valid_q);

    a_ingest_idle :
    assert property (@(posedge clk) !rst_n || u_ingest.job_open_q
        || u_ingest.beat_q == '0 && u_ingest.group_q == '0);

    a_ingest_pad :
    assert property (@(posedge clk) !rst_n || !u_ingest.pad_q
        || u_ingest.job_open_q && u_ingest.beat_q != '0);

    a_ingest_switch :
    assert property (@(posedge clk) !rst_n || !u_ingest.switch_q || u_ingest.pad_q);
  end

  if (PROOF == PROOF_ALL || PROOF == PROOF_READ) begin : g_read
    a_read_on_read :
    assert property (@(posedge clk) !rst_n || !rot_store_rd_valid
        || store_bank_state[rot_store_rd_bank] == BANK_READ);

    a_rot_start_alternates :
    assert property (@(posedge clk) !rst_n || !(rot_store_start || skip_free)
        || (rot_store_start ? rot_store_start_bank : rot_store_free_bank) == read_bank_q);

    a_free_owned :
    assert property (@(posedge clk) !rst_n || !rot_store_free
        || store_bank_state[rot_store_free_bank] inside {BANK_READY, BANK_READ});

    a_read_bank_next :
    assert property (@(posedge clk) !rst_n || read_bank_q == u_rot.next_bank_q);

    a_read_owned :
    assert property (@(posedge clk) !rst_n || read_owned == '1);

    a_free_done :
    assert property (@(posedge clk) !rst_n || !rot_store_free
        || store_bank_state[rot_store_free_bank] == BANK_READY || rot_done[rot_store_free_bank]);
  end

  // reachability
  c_second_round :
  cover property (@(posedge clk) rst_n && rot_store_start && rot_store_start_bank
      && store_bank_state[0] == BANK_FILL);

endmodule
