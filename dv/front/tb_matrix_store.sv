module tb_matrix_store #(
    parameter int GROUPS_PER_BANK = 16,
    parameter int RANDOM_CYCLES   = 20000,
    parameter bit QAM1024         = 1'b0,
    parameter bit PRIOR_INPUT     = 1'b0,
    parameter int LAYERS_MAX      = 4
);

  import anp_pkg::*;

  localparam int WATCHDOG = 200000;

  // RAM word of release 1.0 (1,555 bits) and of the 8-layer build, plus ped_unit with 1024-QAM
  // or priors, and ped_down and the prior weight with priors
  localparam int RAM_WIDTH = ((LAYERS_MAX > 4) ? 3603 : 1555) + ((QAM1024 || PRIOR_INPUT) ? 4 : 0)
      + (PRIOR_INPUT ? 17 : 0);

  logic clk;
  logic rst_n;
  logic ingest_store_start;
  logic ingest_store_start_bank;
  desc_t ingest_store_desc;
  logic ingest_store_close;
  logic ingest_store_close_bank;
  logic [GCOUNT_W-1:0] ingest_store_groups;
  logic qr_store_valid;
  logic qr_store_bank;
  logic [GROUP_W-1:0] qr_store_group;
  grp_entry_t qr_store_entry;
  logic rot_store_start;
  logic rot_store_start_bank;
  logic rot_store_free;
  logic rot_store_free_bank;
  logic rot_store_rd_valid;
  logic rot_store_rd_bank;
  logic [GROUP_W-1:0] rot_store_rd_group;
  grp_entry_t store_rot_rd_entry;
  bank_state_e [NUM_BANKS-1:0] store_bank_state;
  desc_t [NUM_BANKS-1:0] store_bank_desc;
  logic [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count;

  anp_matrix_store #(
      .GROUPS_PER_BANK(GROUPS_PER_BANK),
      .QAM1024        (QAM1024),
      .PRIOR_INPUT    (PRIOR_INPUT),
      .LAYERS_MAX     (LAYERS_MAX)
  ) u_dut (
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

  // reference state, updated from the same inputs as the store
  bank_state_e model_state[NUM_BANKS];
  desc_t model_desc[NUM_BANKS];
  int model_count[NUM_BANKS];
  int model_groups[NUM_BANKS];
  bit model_closed[NUM_BANKS];
  grp_entry_t model_mem[NUM_BANKS][GROUPS_PER_BANK];
  grp_entry_t expected_read;
  bit expected_read_valid;
  grp_entry_t pending_read;
  bit pending_read_valid;
  bit read_seen;

  // driver plan per bank
  int plan_groups[NUM_BANKS];
  bit close_sent[NUM_BANKS];
  int reads_done[NUM_BANKS];

  int errors;
  int cycle;
  int reads_checked;
  int ped_unit_reads;
  int prior_reads;
  int skips_seen;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        $fatal(1, "watchdog expired");
      end
    end
  end

  function automatic grp_entry_t random_entry();
    logic [GRP_ENTRY_W-1:0] bits;
    for (int index = 0; index < GRP_ENTRY_W; index += 32) begin
      bits[index+:32] = $urandom();
    end
    return grp_entry_t'(bits);
  endfunction

  function automatic desc_t random_desc();
    logic [$bits(desc_t)-1:0] bits;
    for (int index = 0; index < $bits(desc_t); index += 32) begin
      bits[index+:32] = $urandom();
    end
    return desc_t'(bits);
  endfunction

  // what a build keeps: its own layers, without 1024-QAM no noise_exp or top modulation bit,
  // without priors no prior fields, and without either no ped_unit
  function automatic grp_entry_t kept_entry(input grp_entry_t entry);
    grp_entry_t result;
    result = entry;
    for (int step = 0; step < NUM_LAYERS_MAX; step++) begin
      if (step >= LAYERS_MAX) begin
        result.qh[step] = '0;
        result.r_diag[step] = '0;
        result.perm[step] = '0;
        result.beta[step] = '0;
        result.rho[step] = '0;
      end else if (LAYERS_MAX <= NUM_LAYERS) begin
        result.perm[step][PERM_W-1] = 1'b0;
      end
    end
    for (int index = offdiag_count(LAYERS_MAX); index < NUM_OFFDIAG_MAX; index++) begin
      result.r_off[index] = '0;
    end
    if (!QAM1024 && !PRIOR_INPUT) begin
      result.ped_unit = '0;
    end
    if (!PRIOR_INPUT) begin
      result.ped_down = '0;
      result.prior_wm = '0;
    end
    return result;
  endfunction

  function automatic desc_t kept_desc(input desc_t desc);
    desc_t result;
    result = desc;
    if (!QAM1024) begin
      for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
        result.cfg.modulation[layer] = mod_e'(desc.cfg.modulation[layer] & 3'b011);
      end
      result.cfg.noise_exp = '0;
    end
    if (!PRIOR_INPUT) begin
      result.cfg.prior_en = 1'b0;
      result.cfg.prior_rm = '0;
      result.cfg.prior_rf = '0;
    end
    if (LAYERS_MAX <= NUM_LAYERS) begin
      result.cfg.layers[LAYERS_W-1] = 1'b0;
      for (int layer = NUM_LAYERS; layer < NUM_LAYERS_MAX; layer++) begin
        result.cfg.modulation[layer] = MOD_QPSK;
      end
    end
    return result;
  endfunction

  task automatic model_reset();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      model_state[bank]  = BANK_FREE;
      model_desc[bank]   = '0;
      model_count[bank]  = 0;
      model_groups[bank] = 0;
      model_closed[bank] = 1'b0;
      plan_groups[bank]  = 0;
      close_sent[bank]   = 1'b0;
      reads_done[bank]   = 0;
    end
    expected_read_valid = 1'b0;
    pending_read_valid  = 1'b0;
  endtask

  task automatic idle_inputs();
    ingest_store_start <= 1'b0;
    ingest_store_start_bank <= 1'b0;
    ingest_store_desc <= '0;
    ingest_store_close <= 1'b0;
    ingest_store_close_bank <= 1'b0;
    ingest_store_groups <= '0;
    qr_store_valid <= 1'b0;
    qr_store_bank <= 1'b0;
    qr_store_group <= '0;
    qr_store_entry <= '0;
    rot_store_start <= 1'b0;
    rot_store_start_bank <= 1'b0;
    rot_store_free <= 1'b0;
    rot_store_free_bank <= 1'b0;
    rot_store_rd_valid <= 1'b0;
    rot_store_rd_bank <= 1'b0;
    rot_store_rd_group <= '0;
  endtask

  // reference update at the clock edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bank_state_e next_state[NUM_BANKS];
      expected_read_valid = pending_read_valid;
      if (pending_read_valid) begin
        expected_read = pending_read;
        read_seen = 1'b1;
      end
      pending_read_valid = rot_store_rd_valid;
      if (rot_store_rd_valid) begin
        pending_read = model_mem[rot_store_rd_bank][rot_store_rd_group];
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        next_state[bank] = model_state[bank];
        case (model_state[bank])
          BANK_FREE: begin
            if (ingest_store_start && ingest_store_start_bank == bank[0]) begin
              next_state[bank]   = BANK_FILL;
              model_desc[bank]   = kept_desc(ingest_store_desc);
              model_count[bank]  = 0;
              model_closed[bank] = 1'b0;
              model_groups[bank] = 0;
            end
          end
          BANK_FILL: begin
            if (model_closed[bank] && model_count[bank] == model_groups[bank]) begin
              next_state[bank] = BANK_READY;
            end
            if (qr_store_valid && qr_store_bank == bank[0]) begin
              model_mem[bank][qr_store_group] = kept_entry(qr_store_entry);
              model_count[bank]++;
            end
            if (ingest_store_close && ingest_store_close_bank == bank[0]) begin
              model_closed[bank] = 1'b1;
              model_groups[bank] = int'(ingest_store_groups);
            end
          end
          BANK_READY: begin
            if (rot_store_free && rot_store_free_bank == bank[0]) begin
              next_state[bank] = BANK_FREE;
            end else if (rot_store_start && rot_store_start_bank == bank[0]) begin
              next_state[bank] = BANK_READ;
            end
          end
          default: begin
            if (rot_store_free && rot_store_free_bank == bank[0]) begin
              next_state[bank] = BANK_FREE;
            end
          end
        endcase
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        model_state[bank] = next_state[bank];
      end
    end
  end

  // compare between edges
  always @(negedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (store_bank_state[bank] !== model_state[bank]) begin
          $error("cycle %0d bank %0d state %0d, expected %0d", cycle, bank, store_bank_state[bank],
                 model_state[bank]);
          errors++;
        end
        if (store_bank_count[bank] !== GCOUNT_W'(model_count[bank])) begin
          $error("cycle %0d bank %0d count %0d, expected %0d", cycle, bank, store_bank_count[bank],
                 model_count[bank]);
          errors++;
        end
        if (model_state[bank] != BANK_FREE && store_bank_desc[bank] !== model_desc[bank]) begin
          $error("cycle %0d bank %0d descriptor differs", cycle, bank);
          errors++;
        end
        if (store_bank_state[bank] == BANK_READY && model_count[bank] != model_groups[bank]) begin
          $error("cycle %0d bank %0d ready before every group was written", cycle, bank);
          errors++;
        end
      end
      // the entry holds until the next read completes, also across a reset
      if (expected_read_valid) begin
        reads_checked++;
        if (expected_read.ped_unit != '0) begin
          ped_unit_reads++;
        end
        if (expected_read.ped_down != '0 && expected_read.prior_wm != '0) begin
          prior_reads++;
        end
      end
      if (read_seen) begin
        if (store_rot_rd_entry !== expected_read) begin
          $error("cycle %0d read data differs", cycle);
          errors++;
        end
      end
    end
  end

  // one cycle of random legal requests
  task automatic drive_random(input int write_pct, input int read_pct);
    int bank;
    bit read_taken;
    @(posedge clk);
    idle_inputs();
    #1;
    read_taken = 1'b0;
    bank = $urandom_range(0, NUM_BANKS - 1);
    case (model_state[bank])
      BANK_FREE: begin
        if ($urandom_range(0, 3) == 0) begin
          ingest_store_start <= 1'b1;
          ingest_store_start_bank <= bank[0];
          ingest_store_desc <= random_desc();
          plan_groups[bank] = $urandom_range(1, GROUPS_PER_BANK);
          close_sent[bank]  = 1'b0;
          reads_done[bank]  = 0;
        end
      end
      BANK_FILL: begin
        if (!close_sent[bank] && $urandom_range(0, 7) == 0) begin
          ingest_store_close <= 1'b1;
          ingest_store_close_bank <= bank[0];
          ingest_store_groups <= GCOUNT_W'(plan_groups[bank]);
          close_sent[bank] = 1'b1;
        end
      end
      BANK_READY: begin
        if ($urandom_range(0, 9) == 0) begin
          rot_store_free <= 1'b1;
          rot_store_free_bank <= bank[0];
          skips_seen++;
        end else if ($urandom_range(0, 1) == 0) begin
          rot_store_start <= 1'b1;
          rot_store_start_bank <= bank[0];
        end
      end
      default: begin
        if (reads_done[bank] > 2 * model_count[bank] && $urandom_range(0, 3) == 0) begin
          rot_store_free <= 1'b1;
          rot_store_free_bank <= bank[0];
        end else if ($urandom_range(0, 99) < read_pct && model_count[bank] > 0) begin
          rot_store_rd_valid <= 1'b1;
          rot_store_rd_bank  <= bank[0];
          rot_store_rd_group <= GROUP_W'($urandom_range(0, model_count[bank] - 1));
          reads_done[bank]++;
          read_taken = 1'b1;
        end
      end
    endcase
    // the qr side writes in group order into its filling bank
    for (int other = 0; other < NUM_BANKS; other++) begin
      if (model_state[other] == BANK_FILL && model_count[other] < plan_groups[other] &&
          $urandom_range(
              0, 99
          ) < write_pct) begin
        qr_store_valid <= 1'b1;
        qr_store_bank  <= other[0];
        qr_store_group <= GROUP_W'(model_count[other]);
        qr_store_entry <= random_entry();
        break;
      end
    end
    if (!read_taken) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (model_state[other] == BANK_READ && model_count[other] > 0 && $urandom_range(
                0, 99
            ) < read_pct) begin
          rot_store_rd_valid <= 1'b1;
          rot_store_rd_bank  <= other[0];
          rot_store_rd_group <= GROUP_W'($urandom_range(0, model_count[other] - 1));
          reads_done[other]++;
          break;
        end
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    idle_inputs();
  endtask

  // directed ownership sequence on one bank
  task automatic directed_bank(input int bank, input int groups);
    grp_entry_t entry;
    @(posedge clk);
    idle_inputs();
    ingest_store_start <= 1'b1;
    ingest_store_start_bank <= bank[0];
    ingest_store_desc <= random_desc();
    for (int group = 0; group < groups; group++) begin
      @(posedge clk);
      idle_inputs();
      entry = random_entry();
      qr_store_valid <= 1'b1;
      qr_store_bank  <= bank[0];
      qr_store_group <= GROUP_W'(group);
      qr_store_entry <= entry;
      // close early, before the last write
      if (group == 0) begin
        ingest_store_close <= 1'b1;
        ingest_store_close_bank <= bank[0];
        ingest_store_groups <= GCOUNT_W'(groups);
      end
      @(posedge clk);
      idle_inputs();
      #1;
      if (group < groups - 1 && model_state[bank] != BANK_FILL) begin
        $error("bank %0d left FILL after %0d of %0d groups", bank, group + 1, groups);
        errors++;
      end
    end
    repeat (2) step();
    if (model_state[bank] != BANK_READY) begin
      $error("bank %0d not READY after close and every write", bank);
      errors++;
    end
    @(posedge clk);
    idle_inputs();
    rot_store_start <= 1'b1;
    rot_store_start_bank <= bank[0];
    for (int group = groups - 1; group >= 0; group--) begin
      @(posedge clk);
      idle_inputs();
      rot_store_rd_valid <= 1'b1;
      rot_store_rd_bank  <= bank[0];
      rot_store_rd_group <= GROUP_W'(group);
    end
    @(posedge clk);
    idle_inputs();
    rot_store_free <= 1'b1;
    rot_store_free_bank <= bank[0];
    step();
  endtask

  initial begin
    errors = 0;
    reads_checked = 0;
    ped_unit_reads = 0;
    prior_reads = 0;
    skips_seen = 0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) step();

    directed_bank(0, 3);
    directed_bank(1, 1);
    directed_bank(0, GROUPS_PER_BANK);

    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      drive_random(60, 70);
    end

    // reset in mid-traffic
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (store_bank_state[bank] !== BANK_FREE) begin
        $error("bank %0d not FREE after reset", bank);
        errors++;
      end
    end

    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      drive_random(30, 90);
    end
    repeat (4) step();

    if ($bits(u_dut.entry_wdata) != RAM_WIDTH) begin
      $error("RAM word of %0d bits, expected %0d", $bits(u_dut.entry_wdata), RAM_WIDTH);
      errors++;
    end
    if (reads_checked < 1000 || skips_seen == 0 || ((QAM1024 || PRIOR_INPUT) && ped_unit_reads < 500)
        || (PRIOR_INPUT && prior_reads < 500)) begin
      $error("too little traffic: %0d reads, %0d with a ped_unit, %0d with prior fields, %0d skips",
             reads_checked, ped_unit_reads, prior_reads, skips_seen);
      errors++;
    end
    $display("store: %0d reads checked, %0d with a ped_unit, %0d with prior fields, %0d skips",
             reads_checked, ped_unit_reads, prior_reads, skips_seen);
    $display("store: RAM word %0d bits", $bits(u_dut.entry_wdata));
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
