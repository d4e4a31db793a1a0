module tb_anp_qr
  import anp_pkg::*;
#(
    parameter bit          QAM1024     = QAM1024_DEF,
    parameter bit          PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter int unsigned LAYERS_MAX  = LAYERS_MAX_DEF
);

  localparam int unsigned GROUP_BEATS = beats_per_group(LAYERS_MAX);
  localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX);
  localparam int unsigned MAX_GROUPS = 1024;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned DRAIN = (LAYERS_MAX > NUM_LAYERS) ? 800 : 400;
  localparam int unsigned HEADER_FIELDS = 17;

  typedef struct {
    logic bank;
    logic [GROUP_W-1:0] group;
    logic [NOISE_W-1:0] noise;
    logic [NEXP_W-1:0] noise_exp;
    logic [LAYERS_W-1:0] layers;
    logic [ANT_W-1:0] antennas;
    mod_e [NUM_LAYERS_MAX-1:0] modulation;
    logic prior_en;
    logic [RM_W-1:0] prior_rm;
    logic [RF_W-1:0] prior_rf;
    cplx16_t beat[GROUP_BEATS];
  } stim_t;

  logic clk;
  logic rst_n;
  logic ingest_qr_valid;
  logic qr_ingest_ready;
  cplx16_t ingest_qr_data;
  logic [BEAT_PORT_W-1:0] ingest_qr_beat;
  logic [NOISE_W-1:0] ingest_qr_noise;
  mtag_t ingest_qr_tag;
  desc_t [NUM_BANKS-1:0] store_qr_desc;
  logic qr_store_valid;
  logic qr_store_bank;
  logic [GROUP_W-1:0] qr_store_group;
  grp_entry_t qr_store_entry;

  anp_qr #(
      .QAM1024    (QAM1024),
      .PRIOR_INPUT(PRIOR_INPUT),
      .LAYERS_MAX (LAYERS_MAX)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ingest_qr_valid(ingest_qr_valid),
      .qr_ingest_ready(qr_ingest_ready),
      .ingest_qr_data (ingest_qr_data),
      .ingest_qr_beat (ingest_qr_beat),
      .ingest_qr_noise(ingest_qr_noise),
      .ingest_qr_tag  (ingest_qr_tag),
      .store_qr_desc  (store_qr_desc),
      .qr_store_valid (qr_store_valid),
      .qr_store_bank  (qr_store_bank),
      .qr_store_group (qr_store_group),
      .qr_store_entry (qr_store_entry)
  );

  // cases from the generator
  stim_t stim[MAX_GROUPS];
  logic expect_bank[MAX_GROUPS];
  logic [GROUP_W-1:0] expect_group[MAX_GROUPS];
  grp_entry_t expect_entry[MAX_GROUPS];
  int num_groups;
  string test_dir;
  int gap_percent;
  int reset_group;
  int scramble;

  // scoreboard
  int pending[$];
  int start_cycle[MAX_GROUPS];
  int cycle;
  int errors;
  int checked;
  int groups_sent;
  int groups_lost;
  int latency_min;
  int latency_max;
  int last_start;
  int interval_max;
  int last_write;
  int write_interval_min;
  bit measure_interval;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic desc_t random_desc();
    desc_t desc;
    desc.cfg.layers = LAYERS_W'($urandom_range(1, LAYERS_MAX));
    desc.cfg.antennas = ANT_W'($urandom_range(1, NUM_ANT));
    desc.cfg.modulation = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      desc.cfg.modulation[layer] = mod_e'($urandom_range(0, QAM1024 ? 4 : 3));
    end
    desc.cfg.noise_exp = QAM1024 ? NEXP_W'($urandom) : '0;
    desc.cfg.k = K_W'($urandom);
    desc.cfg.group_size = GSIZE_W'($urandom);
    desc.cfg.subcarriers = SUBC_W'($urandom);
    desc.cfg.symbols = SYMB_W'($urandom);
    desc.cfg.llr_scale = LLR_SCALE_W'($urandom);
    desc.cfg.llr_clip = LLR_CLIP_W'($urandom);
    desc.cfg.bit_order = 1'($urandom);
    desc.cfg.prior_en = PRIOR_INPUT ? 1'($urandom) : 1'b0;
    desc.cfg.prior_rm = RM_W'($urandom_range(128, 256));
    desc.cfg.prior_rf = RF_W'($urandom_range(1, 8));
    desc.job_id = JOB_ID_W'($urandom);
    desc.slot = SLOT_W'($urandom);
    return desc;
  endfunction

  function automatic desc_t case_desc(int index);
    desc_t desc;
    desc = random_desc();
    desc.cfg.layers = stim[index].layers;
    desc.cfg.antennas = stim[index].antennas;
    desc.cfg.modulation = stim[index].modulation;
    desc.cfg.noise_exp = stim[index].noise_exp;
    desc.cfg.prior_en = stim[index].prior_en;
    if (stim[index].prior_en) begin
      desc.cfg.prior_rm = stim[index].prior_rm;
      desc.cfg.prior_rf = stim[index].prior_rf;
    end
    return desc;
  endfunction

  task automatic read_cases();
    int fd;
    int count;
    logic [31:0] fields[HEADER_FIELDS];
    logic [31:0] word;
    logic [31:0] bank;
    logic [31:0] group;
    fd = $fopen({test_dir, "/qr_stim.hex"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/qr_stim.hex", test_dir);
    end
    num_groups = 0;
    while (num_groups < MAX_GROUPS) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11],
          fields[12],
          fields[13],
          fields[14],
          fields[15],
          fields[16]
      );
      if (count != HEADER_FIELDS) begin
        break;
      end
      stim[num_groups].bank = fields[0][0];
      stim[num_groups].group = GROUP_W'(fields[1]);
      stim[num_groups].noise = NOISE_W'(fields[2]);
      stim[num_groups].noise_exp = NEXP_W'(fields[3]);
      stim[num_groups].layers = LAYERS_W'(fields[4]);
      stim[num_groups].antennas = ANT_W'(fields[5]);
      for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
        stim[num_groups].modulation[layer] = mod_e'(fields[6+layer][MOD_CODE_W-1:0]);
        if (!QAM1024 && stim[num_groups].modulation[layer][MOD_W]) begin
          $fatal(1, "group %0d needs the 1024-QAM build", num_groups);
        end
      end
      stim[num_groups].prior_en = fields[14][0];
      stim[num_groups].prior_rm = RM_W'(fields[15]);
      stim[num_groups].prior_rf = RF_W'(fields[16]);
      if (!PRIOR_INPUT && stim[num_groups].prior_en) begin
        $fatal(1, "group %0d needs the a-priori input build", num_groups);
      end
      if (!QAM1024 && stim[num_groups].noise_exp != '0) begin
        $fatal(1, "group %0d needs the 1024-QAM build", num_groups);
      end
      if (stim[num_groups].layers > LAYERS_W'(LAYERS_MAX)) begin
        $fatal(1, "group %0d needs the 8-layer build", num_groups);
      end
      for (int beat = 0; beat < GROUP_BEATS; beat++) begin
        if ($fscanf(fd, "%h", word) != 1) begin
          $fatal(1, "short stimulus in group %0d", num_groups);
        end
        stim[num_groups].beat[beat] = word;
      end
      num_groups++;
    end
    $fclose(fd);
    fd = $fopen({test_dir, "/qr_expect.hex"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/qr_expect.hex", test_dir);
    end
    for (int index = 0; index < num_groups; index++) begin
      if ($fscanf(fd, "%h %h %h", bank, group, expect_entry[index]) != 3) begin
        $fatal(1, "short expected file at group %0d", index);
      end
      expect_bank[index]  = bank[0];
      expect_group[index] = GROUP_W'(group);
    end
    $fclose(fd);
  endtask

  task automatic report_entry(input grp_entry_t got, input grp_entry_t want);
    for (int step = 0; step < NUM_LAYERS_MAX; step++) begin
      for (int antenna = 0; antenna < NUM_ANT; antenna++) begin
        if (got.qh[step][antenna] !== want.qh[step][antenna]) begin
          $display("  qh[%0d][%0d] got (%0d, %0d) expected (%0d, %0d)", step, antenna,
                   got.qh[step][antenna].re, got.qh[step][antenna].im, want.qh[step][antenna].re,
                   want.qh[step][antenna].im);
        end
      end
      if (got.r_diag[step] !== want.r_diag[step]) begin
        $display("  r_diag[%0d] got %0d expected %0d", step, got.r_diag[step], want.r_diag[step]);
      end
      if (got.perm[step] !== want.perm[step]) begin
        $display("  perm[%0d] got %0d expected %0d", step, got.perm[step], want.perm[step]);
      end
      if (got.beta[step] !== want.beta[step]) begin
        $display("  beta[%0d] got %0d expected %0d", step, got.beta[step], want.beta[step]);
      end
      if (got.rho[step] !== want.rho[step]) begin
        $display("  rho[%0d] got %0d expected %0d", step, got.rho[step], want.rho[step]);
      end
    end
    for (int pair = 0; pair < NUM_OFFDIAG_MAX; pair++) begin
      if (got.r_off[pair] !== want.r_off[pair]) begin
        $display("  r_off[%0d] got (%0d, %0d) expected (%0d, %0d)", pair, got.r_off[pair].re,
                 got.r_off[pair].im, want.r_off[pair].re, want.r_off[pair].im);
      end
    end
    if (got.ns_mant !== want.ns_mant || got.ns_exp !== want.ns_exp) begin
      $display("  noise scale got %0d/%0d expected %0d/%0d", got.ns_mant, got.ns_exp, want.ns_mant,
               want.ns_exp);
    end
    if (got.exponent !== want.exponent) begin
      $display("  exponent got %0d expected %0d", got.exponent, want.exponent);
    end
    if (got.ped_unit !== want.ped_unit || got.ped_down !== want.ped_down) begin
      $display("  ped unit got %0d/-%0d expected %0d/-%0d", got.ped_unit, got.ped_down,
               want.ped_unit, want.ped_down);
    end
    if (got.prior_wm !== want.prior_wm) begin
      $display("  prior weight got %0d expected %0d", got.prior_wm, want.prior_wm);
    end
  endtask

  // entries out
  always @(posedge clk) begin
    if (rst_n && qr_store_valid) begin
      if (pending.size() == 0) begin
        $error("entry written for bank %0d group %0d with no group outstanding", qr_store_bank,
               qr_store_group);
        errors++;
      end else begin
        int index;
        int latency;
        index   = pending.pop_front();
        latency = cycle - start_cycle[index];
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (last_write >= 0 && cycle - last_write < write_interval_min) begin
          write_interval_min = cycle - last_write;
        end
        last_write = cycle;
        if (qr_store_bank !== expect_bank[index] || qr_store_group !== expect_group[index]
            || qr_store_entry !== expect_entry[index]) begin
          $error("group %0d (bank %0d group %0d): entry mismatch", index, expect_bank[index],
                 expect_group[index]);
          if (qr_store_bank !== expect_bank[index] || qr_store_group !== expect_group[index]) begin
            $display("  tag got %0d/%0d", qr_store_bank, qr_store_group);
          end
          report_entry(qr_store_entry, expect_entry[index]);
          errors++;
        end
        checked++;
      end
    end
  end

  // beats in
  task automatic idle_gap();
    while (gap_percent > 0 && $urandom_range(
        0, 99
    ) < gap_percent) begin
      ingest_qr_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic send_group(input int index, input bit reset_inside);
    int beat;
    beat = 0;
    store_qr_desc[stim[index].bank] <= case_desc(index);
    if (scramble != 0) begin
      store_qr_desc[!stim[index].bank] <= random_desc();
    end
    while (beat < GROUP_BEATS) begin
      if (reset_inside && beat == GROUP_BEATS / 2) begin
        ingest_qr_valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        pending.delete();
        groups_lost++;
        rst_n <= 1'b1;
        @(posedge clk);
        return;
      end
      idle_gap();
      ingest_qr_valid <= 1'b1;
      ingest_qr_data  <= stim[index].beat[beat];
      ingest_qr_beat  <= BEAT_PORT_W'(beat);
      ingest_qr_noise <= stim[index].noise;
      ingest_qr_tag   <= '{bank: stim[index].bank, group: stim[index].group};
      @(posedge clk);
      while (!qr_ingest_ready) begin
        @(posedge clk);
      end
      if (beat == 0) begin
        start_cycle[index] = cycle - 1;
        if (measure_interval && last_start >= 0 && cycle - 1 - last_start > interval_max) begin
          interval_max = cycle - 1 - last_start;
        end
        last_start = cycle - 1;
        // the descriptors may change once beat 0 is taken
        if (scramble != 0) begin
          store_qr_desc[0] <= random_desc();
          store_qr_desc[1] <= random_desc();
        end
      end
      if (beat == GROUP_BEATS - 1) begin
        pending.push_back(index);
        groups_sent++;
      end
      beat++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    if (!$value$plusargs("gap_percent=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("reset_group=%d", reset_group)) reset_group = -1;
    if (!$value$plusargs("scramble=%d", scramble)) scramble = 0;
    cycle = 0;
    errors = 0;
    checked = 0;
    groups_sent = 0;
    groups_lost = 0;
    latency_min = WATCHDOG;
    latency_max = 0;
    last_start = -1;
    interval_max = 0;
    last_write = -1;
    write_interval_min = WATCHDOG;
    measure_interval = (gap_percent == 0);
    read_cases();
    $display("read %0d groups from %s", num_groups, test_dir);

    // a falling edge before the first clock resets a random start state
    rst_n = 1'b1;
    ingest_qr_valid = 1'b0;
    ingest_qr_data = '0;
    ingest_qr_beat = '0;
    ingest_qr_noise = '0;
    ingest_qr_tag = '0;
    store_qr_desc[0] = random_desc();
    store_qr_desc[1] = random_desc();
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int index = 0; index < num_groups; index++) begin
      if (index == reset_group) begin
        // everything in flight is lost with the reset
        send_group(index, 1'b1);
        last_start = -1;
        last_write = -1;
      end else begin
        send_group(index, 1'b0);
      end
    end
    ingest_qr_valid <= 1'b0;

    repeat (DRAIN) @(posedge clk);
    if (pending.size() != 0) begin
      $error("%0d groups never written", pending.size());
      errors++;
    end
    $display("groups sent %0d, entries checked %0d, groups dropped by reset %0d", groups_sent,
             checked, groups_lost);
    if (measure_interval) begin
      $display("initiation interval %0d cycles (groups offered back to back)", interval_max);
      $display("entry write interval at least %0d cycles", write_interval_min);
      if (interval_max > GROUP_BEATS) begin
        $error("initiation interval %0d above %0d cycles", interval_max, GROUP_BEATS);
        errors++;
      end
    end
    $display("latency from beat 0 to the entry write %0d to %0d cycles", latency_min, latency_max);
    if (checked == 0) begin
      $error("no entry checked");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
