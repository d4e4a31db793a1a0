module tb_config #(
    parameter int GROUPS_PER_BANK = 2,
    parameter int JOBS = 60
);

  import anp_pkg::*;

  localparam int WATCHDOG = JOBS * 2000;
  localparam int GSIZE_LIMIT = 2;
  localparam int SYMBOLS_LIMIT = 2;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    int res;
    bit skip;
  } sample_job_t;

  logic                   clk;
  logic                   rst_n;
  logic                   s_chan_tvalid;
  logic                   s_chan_tlast;
  logic [    NOISE_W-1:0] chan_noise_in;
  logic                   chan_last_group_in;
  logic [     SLOT_W-1:0] chan_slot_in;
  logic                   regs_ingest_enable;
  cfg_t                   regs_ingest_cfg;
  logic [   JOB_ID_W-1:0] regs_ingest_job_id;
  logic                   qr_ready_in;
  logic                   qr_write_in;
  logic                   s_samp_tvalid;
  logic                   s_samp_tlast;
  logic [SAMP_USER_W-1:0] s_samp_tuser;
  logic                   regs_rot_enable;
  logic                   disp_rot_ready;

  anp_config_formal #(
      .GROUPS_PER_BANK(GROUPS_PER_BANK),
      .GSIZE_LIMIT    (GSIZE_LIMIT),
      .SYMBOLS_LIMIT  (SYMBOLS_LIMIT)
  ) u_harness (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_chan_tvalid     (s_chan_tvalid),
      .s_chan_tlast      (s_chan_tlast),
      .chan_noise_in     (chan_noise_in),
      .chan_last_group_in(chan_last_group_in),
      .chan_slot_in      (chan_slot_in),
      .regs_ingest_enable(regs_ingest_enable),
      .regs_ingest_cfg   (regs_ingest_cfg),
      .regs_ingest_job_id(regs_ingest_job_id),
      .qr_ready_in       (qr_ready_in),
      .qr_write_in       (qr_write_in),
      .s_samp_tvalid     (s_samp_tvalid),
      .s_samp_tlast      (s_samp_tlast),
      .s_samp_tuser      (s_samp_tuser),
      .regs_rot_enable   (regs_rot_enable),
      .disp_rot_ready    (disp_rot_ready)
  );

  int errors;
  int cycle;
  int chan_jobs;
  int samp_jobs_done;
  int ingest_starts;
  int rot_starts;
  int rot_skips;
  bit chan_done;
  sample_job_t sample_queue[$];

  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = !clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("b0 %s b1 %s cnt %0d %0d groups %0d %0d closed %0d %0d qr %0d",
               u_harness.store_bank_state[0].name(), u_harness.store_bank_state[1].name(),
               u_harness.u_store.g_bank[0].count_q, u_harness.u_store.g_bank[1].count_q,
               u_harness.u_store.g_bank[0].groups_q, u_harness.u_store.g_bank[1].groups_q,
               u_harness.u_store.g_bank[0].closed_q, u_harness.u_store.g_bank[1].closed_q,
               u_harness.qr_count_q);
      $display("starts %0d skips %0d slots %0d %0d", rot_starts, rot_skips,
               u_harness.store_bank_desc[0].slot, u_harness.store_bank_desc[1].slot);
      $display("banks %p ingest open %0d rot open %0d queue %0d", u_harness.store_bank_state,
               u_harness.u_ingest.job_open_q, u_harness.u_rot.job_open_q, sample_queue.size());
      $fatal(1, "watchdog at cycle %0d, %0d channel jobs, %0d sample jobs", cycle, chan_jobs,
             samp_jobs_done);
    end
  end

  // job ids and bank events, as the register file counts them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ingest_job_id <= '0;
    end else if (u_harness.frame_regs_job_start) begin
      regs_ingest_job_id <= regs_ingest_job_id + JOB_ID_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_starts <= 0;
      rot_starts <= 0;
      rot_skips <= 0;
    end else begin
      ingest_starts <= ingest_starts + int'(u_harness.ingest_store_start);
      rot_starts <= rot_starts + int'(u_harness.rot_store_start);
      rot_skips <= rot_skips + int'(u_harness.skip_free);
    end
  end

  // background noise on the handshakes
  always @(negedge clk) begin
    qr_ready_in = $urandom_range(0, 9) < 8;
    qr_write_in = $urandom_range(0, 1);
    disp_rot_ready = $urandom_range(0, 9) < 7;
    regs_ingest_enable = $urandom_range(0, 19) != 0;
    regs_rot_enable = $urandom_range(0, 19) != 0;
  end

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    cfg = cfg_t'({$urandom(), $urandom(), $urandom()});
    cfg.group_size = GSIZE_W'($urandom_range(1, GSIZE_LIMIT));
    cfg.subcarriers = SUBC_W'($urandom_range(1, int'(cfg.group_size) * GROUPS_PER_BANK));
    cfg.symbols = SYMB_W'($urandom_range(1, SYMBOLS_LIMIT));
    cfg.noise_exp = '0;
    cfg.prior_en = 1'b0;
    cfg.prior_rm = '0;
    cfg.prior_rf = '0;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      cfg.modulation[layer] = mod_e'(cfg.modulation[layer][MOD_W-1:0]);
    end
    cfg.layers[LAYERS_W-1] = 1'b0;
    for (int layer = NUM_LAYERS; layer < NUM_LAYERS_MAX; layer++) begin
      cfg.modulation[layer] = MOD_QPSK;
    end
    return cfg;
  endfunction

  task automatic chan_beat(input logic [SLOT_W-1:0] slot, input logic last_group, input logic last);
    @(negedge clk);
    s_chan_tvalid = 1'b1;
    chan_slot_in = slot;
    chan_last_group_in = last_group;
    chan_noise_in = NOISE_W'($urandom());
    s_chan_tlast = last;
    do @(posedge clk); while (!u_harness.s_chan_tready);
    @(negedge clk);
    s_chan_tvalid = 1'b0;
  endtask

  // channel side, with an early tlast or an early slot change now and then
  task automatic chan_side();
    logic [SLOT_W-1:0] slot;
    bit skip;
    slot = SLOT_W'($urandom());
    skip = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      cfg_t cfg;
      int   groups;
      int   fault;
      int   res;
      cfg = random_cfg();
      @(negedge clk);
      regs_ingest_cfg = cfg;
      groups = (int'(cfg.subcarriers) + int'(cfg.group_size) - 1) / int'(cfg.group_size);
      fault = int'($urandom % 10);
      for (int group = 0; group < groups; group++) begin
        for (int beat = 0; beat < BEATS_PER_GROUP; beat++) begin
          if (fault == 0 && group == 0 && beat == 12) begin
            chan_beat(slot, group == groups - 1, 1'b1);
            break;
          end
          chan_beat(slot, group == groups - 1, beat == BEATS_PER_GROUP - 1);
        end
        if (fault == 1 && groups > 1) begin
          break;
        end
      end
      res = int'(cfg.subcarriers) * int'(cfg.symbols);
      if ($urandom_range(0, 9) == 0) begin
        res = $urandom_range(1, res);
      end
      skip = !skip && ($urandom_range(0, 9) == 0);
      sample_queue.push_back('{slot: slot, res: res, skip: skip});
      chan_jobs++;
      slot = slot + SLOT_W'(1);
    end
    chan_done = 1'b1;
  endtask

  task automatic samp_beat(input logic [SLOT_W-1:0] slot, input logic last);
    @(negedge clk);
    s_samp_tvalid = 1'b1;
    s_samp_tuser  = slot;
    s_samp_tlast  = last;
    do @(posedge clk); while (!u_harness.s_samp_tready);
    @(negedge clk);
    s_samp_tvalid = 1'b0;
  endtask

  // sample side, skipping a job or cutting it short now and then
  task automatic samp_side();
    forever begin
      sample_job_t job;
      wait (sample_queue.size() != 0);
      job = sample_queue.pop_front();
      if (!job.skip || chan_done && sample_queue.size() == 0) begin
        for (int re = 0; re < job.res; re++) begin
          samp_beat(job.slot, re == job.res - 1);
        end
      end
      samp_jobs_done++;
    end
  endtask

  initial begin
    errors = 0;
    chan_jobs = 0;
    samp_jobs_done = 0;
    chan_done = 1'b0;
    s_chan_tvalid = 1'b0;
    s_chan_tlast = 1'b0;
    chan_noise_in = '0;
    chan_last_group_in = 1'b0;
    chan_slot_in = '0;
    regs_ingest_cfg = random_cfg();
    s_samp_tvalid = 1'b0;
    s_samp_tlast = 1'b0;
    s_samp_tuser = '0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      chan_side();
      samp_side();
    join_none

    wait (chan_done && samp_jobs_done == JOBS);
    repeat (200) @(posedge clk);

    if (ingest_starts != JOBS) begin
      $error("%0d jobs started at the ingest, expected %0d", ingest_starts, JOBS);
      errors++;
    end
    if (rot_starts + rot_skips != JOBS || rot_skips == 0 || rot_starts < JOBS / 2) begin
      $error("%0d rotation starts and %0d skips for %0d jobs", rot_starts, rot_skips, JOBS);
      errors++;
    end
    if (u_harness.store_bank_state != {NUM_BANKS{BANK_FREE}}) begin
      $error("banks not free at the end");
      errors++;
    end
    if (u_harness.u_chk.failures != 0) begin
      $error("%0d assertion failures", u_harness.u_chk.failures);
      errors++;
    end

    $display("%0d jobs, %0d started by the rotation, %0d skipped", JOBS, rot_starts, rot_skips);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

bind anp_config_formal anp_config_chk u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ingest_job_open        (u_ingest.job_open_q),
    .ingest_job_bank        (u_ingest.job_bank_q),
    .ingest_group_count     (u_ingest.group_q),
    .ingest_beat            (u_ingest.beat_q),
    .ingest_pad             (u_ingest.pad_q),
    .ingest_switch          (u_ingest.switch_q),
    .ingest_group_end       (u_ingest.group_end),
    .ingest_group_bank      (u_ingest.bank_now),
    .skid_out_valid         (u_ingest.u_out_skid.out_valid_q),
    .skid_held              (u_ingest.u_out_skid.skid_valid_q),
    .ingest_store_start     (ingest_store_start),
    .ingest_store_start_bank(ingest_store_start_bank),
    .ingest_store_desc      (ingest_store_desc),
    .ingest_store_close     (ingest_store_close),
    .ingest_store_close_bank(ingest_store_close_bank),
    .ingest_store_groups    (ingest_store_groups),
    .qr_group_done          (qr_group_done),
    .qr_count               (qr_count_q),
    .ingest_qr_tag          (ingest_qr_tag),
    .qr_store_valid         (qr_store_valid),
    .qr_store_bank          (qr_store_bank),
    .rot_store_start        (rot_store_start),
    .rot_store_start_bank   (rot_store_start_bank),
    .rot_store_free         (rot_store_free),
    .rot_store_free_bank    (rot_store_free_bank),
    .rot_store_rd_valid     (rot_store_rd_valid),
    .rot_store_rd_bank      (rot_store_rd_bank),
    .rot_job_open           (u_rot.job_open_q),
    .rot_job_bank           (u_rot.job_bank_q),
    .store_bank_state       (store_bank_state),
    .store_bank_desc        (store_bank_desc),
    .store_bank_count       (store_bank_count),
    .store_bank_closed      (bank_closed),
    .store_bank_groups      (bank_groups),
    .rot_job_desc           (u_rot.job_desc_q)
);
