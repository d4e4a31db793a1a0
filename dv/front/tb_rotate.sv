module tb_rotate #(
    parameter int NUM_LANES   = 2,
    parameter bit QAM1024     = 1'b0,
    parameter int LAYERS_MAX  = 4,
    parameter bit PRIOR_INPUT = 1'b0,
    parameter int LLR_W       = 8
);

  import anp_pkg::*;

  localparam int WATCHDOG = 500000;
  localparam int PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W);

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic tlast;
    logic [SAMP_DATA_W-1:0] data;
  } samp_beat_t;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic tlast;
    logic [PRIOR_DATA_W-1:0] data;
  } prior_beat_t;

  logic clk;
  logic rst_n;
  logic [SAMP_DATA_W-1:0] s_samp_tdata;
  logic [SAMP_USER_W-1:0] s_samp_tuser;
  logic s_samp_tlast;
  logic s_samp_tvalid;
  logic s_samp_tready;
  logic [PRIOR_DATA_W-1:0] s_prior_tdata;
  logic [SAMP_USER_W-1:0] s_prior_tuser;
  logic s_prior_tlast;
  logic s_prior_tvalid;
  logic s_prior_tready;
  logic regs_rot_enable;
  logic rot_samp_enable;
  logic rot_prior_enable;
  logic rot_regs_frame_err;
  logic rot_regs_job_skip;
  logic rot_regs_prior_err;
  bank_state_e [NUM_BANKS-1:0] store_bank_state;
  desc_t [NUM_BANKS-1:0] store_bank_desc;
  logic [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count;
  logic rot_store_start;
  logic rot_store_start_bank;
  logic rot_store_free;
  logic rot_store_free_bank;
  logic rot_store_rd_valid;
  logic rot_store_rd_bank;
  logic [GROUP_W-1:0] rot_store_rd_group;
  grp_entry_t store_rot_rd_entry;
  logic rot_disp_valid;
  logic disp_rot_ready;
  vec_t rot_disp_vec;
  dprior_t rot_disp_prior;
  pcode_t rot_disp_code;

  anp_rotate #(
      .NUM_LANES  (NUM_LANES),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT),
      .LLR_W      (LLR_W)
  ) u_dut (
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

  // files from the generator
  desc_t job_desc[$];
  int job_count[$];
  int job_first[$];
  grp_entry_t entries[$];
  samp_beat_t samples[$];
  prior_beat_t priors[$];
  vec_t expected[$];
  dprior_t expected_prior[$];
  pcode_t expected_code[$];
  int expected_frame_errors;
  int expected_skips;
  int expected_prior_errors;
  int expected_prior_taken;
  int job_total;

  // store stand-in
  bank_state_e bank_state[NUM_BANKS];
  desc_t bank_desc[NUM_BANKS];
  int bank_count[NUM_BANKS];
  int bank_first[NUM_BANKS];
  int next_job;
  grp_entry_t read_entry;
  bit read_valid;

  int errors;
  int cycle;
  int next_sample;
  int next_prior;
  int next_vector;
  int frame_errors;
  int skips;
  int prior_errors;
  int valid_pct;
  int prior_valid_pct;
  int ready_pct;
  int reset_at;
  bit reset_done;
  int first_valid_cycle;
  int first_accept_cycle;
  int last_accept_cycle;
  int long_gaps;
  int first_latency;
  bit check_rate;
  string test_dir;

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
        $fatal(1, "watchdog expired at vector %0d of %0d", next_vector, expected.size());
      end
    end
  end

  task automatic read_files();
    int file;
    int jobs;
    int beats;
    int vectors;
    int count;
    int tlast;
    logic [SLOT_W-1:0] slot;
    logic [SAMP_DATA_W-1:0] data;
    logic [GRP_ENTRY_W-1:0] entry;
    logic [$bits(desc_t)-1:0] desc;
    logic [$bits(vec_t)-1:0] vec;
    logic [$bits(dprior_t)-1:0] prior;
    logic [$bits(pcode_t)-1:0] code;
    logic [PRIOR_DATA_W-1:0] prior_data;
    int prior_beats;

    file = $fopen({test_dir, "/counts.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "no %s/counts.txt", test_dir);
    end
    if ($fscanf(
            file,
            "%d %d %d %d %d %d %d %d",
            jobs,
            beats,
            vectors,
            expected_frame_errors,
            expected_skips,
            prior_beats,
            expected_prior_errors,
            expected_prior_taken
        ) != 8) begin
      $fatal(1, "short %s/counts.txt", test_dir);
    end
    $fclose(file);
    job_total = jobs;

    file = $fopen({test_dir, "/jobs.txt"}, "r");
    for (int job = 0; job < jobs; job++) begin
      void'($fscanf(file, "%h %d", desc, count));
      job_desc.push_back(desc_t'(desc));
      job_count.push_back(count);
      job_first.push_back(entries.size());
      for (int group = 0; group < count; group++) begin
        void'($fscanf(file, "%h", entry));
        entries.push_back(grp_entry_t'(entry));
      end
    end
    $fclose(file);

    file = $fopen({test_dir, "/samples.txt"}, "r");
    for (int beat = 0; beat < beats; beat++) begin
      void'($fscanf(file, "%h %d %h", slot, tlast, data));
      samples.push_back('{slot, tlast[0], data});
    end
    $fclose(file);

    file = $fopen({test_dir, "/priors.txt"}, "r");
    for (int beat = 0; beat < prior_beats; beat++) begin
      void'($fscanf(file, "%h %d %h", slot, tlast, prior_data));
      priors.push_back('{slot, tlast[0], prior_data});
    end
    if (prior_beats > 0) begin
      $fclose(file);
    end

    file = $fopen({test_dir, "/expected.txt"}, "r");
    for (int index = 0; index < vectors; index++) begin
      void'($fscanf(file, "%h %h %h", vec, prior, code));
      expected.push_back(vec_t'(vec));
      expected_prior.push_back(dprior_t'(prior));
      expected_code.push_back(pcode_t'(code));
    end
    $fclose(file);
  endtask

  // bank loading, start and release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_state[bank] <= BANK_FREE;
        bank_desc[bank]  <= '0;
        bank_count[bank] <= 0;
        bank_first[bank] <= 0;
      end
      next_job <= 0;
    end else begin
      if (rot_store_start) begin
        bank_state[rot_store_start_bank] <= BANK_READ;
      end
      if (rot_store_free) begin
        bank_state[rot_store_free_bank] <= BANK_FREE;
        if (rot_regs_job_skip === 1'bx) begin
          errors++;
        end
      end
      if (next_job < job_desc.size() && bank_state[next_job%NUM_BANKS] == BANK_FREE &&
          $urandom_range(
              0, 3
          ) == 0) begin
        bank_state[next_job%NUM_BANKS] <= BANK_READY;
        bank_desc[next_job%NUM_BANKS] <= job_desc[next_job];
        bank_count[next_job%NUM_BANKS] <= job_count[next_job];
        bank_first[next_job%NUM_BANKS] <= job_first[next_job];
        next_job <= next_job + 1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      store_bank_state[bank] = bank_state[bank];
      store_bank_desc[bank]  = bank_desc[bank];
      store_bank_count[bank] = GCOUNT_W'(bank_count[bank]);
    end
  end

  // entry reads, two cycles, the entry held until the next read completes
  always @(posedge clk or negedge rst_n) begin
    int index;
    index = bank_first[rot_store_rd_bank] + int'(rot_store_rd_group);
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= rot_store_rd_valid;
      if (read_valid) begin
        store_rot_rd_entry <= read_entry;
      end
      if (rot_store_rd_valid) begin
        if (int'(rot_store_rd_group) >= bank_count[rot_store_rd_bank]) begin
          $error("cycle %0d read of group %0d beyond the written count", cycle, rot_store_rd_group);
          errors++;
          read_entry <= 'x;
        end else begin
          read_entry <= entries[index];
        end
      end
    end
  end

  // sample driver
  initial begin
    s_samp_tvalid = 1'b0;
    s_samp_tdata  = '0;
    s_samp_tuser  = '0;
    s_samp_tlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_samp_tvalid <= 1'b0;
      end else if (s_samp_tvalid && s_samp_tready) begin
        if (first_accept_cycle < 0) begin
          first_accept_cycle = cycle;
        end else if (cycle - last_accept_cycle > 2) begin
          long_gaps++;
        end
        last_accept_cycle = cycle;
        next_sample++;
        s_samp_tvalid <= 1'b0;
      end
      #1;
      if (rst_n && next_sample < samples.size() && (s_samp_tvalid || $urandom_range(
              0, 99
          ) < valid_pct)) begin
        s_samp_tvalid <= 1'b1;
        s_samp_tdata  <= samples[next_sample].data;
        s_samp_tuser  <= samples[next_sample].slot;
        s_samp_tlast  <= samples[next_sample].tlast;
      end
    end
  end

  // prior driver
  initial begin
    s_prior_tvalid = 1'b0;
    s_prior_tdata  = '0;
    s_prior_tuser  = '0;
    s_prior_tlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_prior_tvalid <= 1'b0;
      end else if (s_prior_tvalid && s_prior_tready) begin
        next_prior++;
        s_prior_tvalid <= 1'b0;
      end
      #1;
      if (rst_n && next_prior < priors.size() && (s_prior_tvalid || $urandom_range(
              0, 99
          ) < prior_valid_pct)) begin
        s_prior_tvalid <= 1'b1;
        s_prior_tdata  <= priors[next_prior].data;
        s_prior_tuser  <= priors[next_prior].slot;
        s_prior_tlast  <= priors[next_prior].tlast;
      end
    end
  end

  // dispatcher stand-in
  always @(posedge clk) begin
    disp_rot_ready <= ($urandom_range(0, 99) < ready_pct);
    if (rst_n && rot_regs_frame_err) begin
      frame_errors++;
    end
    if (rst_n && rot_regs_job_skip) begin
      skips++;
    end
    if (rst_n && rot_regs_prior_err) begin
      prior_errors++;
    end
    if (rst_n && rot_disp_valid && first_valid_cycle < 0) begin
      first_valid_cycle = cycle;
    end
    if (rst_n && rot_disp_valid && disp_rot_ready) begin
      if (next_vector >= expected.size()) begin
        $error("cycle %0d unexpected vector", cycle);
        errors++;
      end else begin
        if (rot_disp_vec !== expected[next_vector]) begin
          $error("cycle %0d vector %0d differs", cycle, next_vector);
          if (rot_disp_vec.z !== expected[next_vector].z) begin
            for (int index = 0; index < NUM_LAYERS_MAX; index++) begin
              $display("  z[%0d] %0d %0d, expected %0d %0d", index, rot_disp_vec.z[index].re,
                       rot_disp_vec.z[index].im, expected[next_vector].z[index].re,
                       expected[next_vector].z[index].im);
            end
          end
          if (rot_disp_vec.ctx !== expected[next_vector].ctx) begin
            $display("  ctx %h\n  exp %h", rot_disp_vec.ctx, expected[next_vector].ctx);
          end
          errors++;
        end
        if (rot_disp_prior !== expected_prior[next_vector]) begin
          $error("cycle %0d vector %0d priors differ", cycle, next_vector);
          for (int index = 0; index < NUM_LAYERS_MAX; index++) begin
            for (int axis = 0; axis < 2; axis++) begin
              if (rot_disp_prior.axis[index][axis] !== expected_prior[next_vector].axis[index][axis]) begin
                $display("  layer %0d axis %0d %h, expected %h", index, axis,
                         rot_disp_prior.axis[index][axis],
                         expected_prior[next_vector].axis[index][axis]);
              end
            end
          end
          errors++;
        end
        if (rot_disp_code !== expected_code[next_vector]) begin
          $error("cycle %0d vector %0d codes differ\n  %h\n  expected %h", cycle, next_vector,
                 rot_disp_code, expected_code[next_vector]);
          errors++;
        end
        next_vector++;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    regs_rot_enable = 1'b0;
    errors = 0;
    frame_errors = 0;
    skips = 0;
    next_sample = 0;
    next_prior = 0;
    prior_errors = 0;
    next_vector = 0;
    reset_done = 1'b0;
    first_valid_cycle = -1;
    first_accept_cycle = -1;
    last_accept_cycle = -1;
    long_gaps = 0;
    check_rate = $test$plusargs("check_rate");
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      test_dir = ".";
    end
    if (!$value$plusargs("valid_pct=%d", valid_pct)) begin
      valid_pct = 100;
    end
    if (!$value$plusargs("ready_pct=%d", ready_pct)) begin
      ready_pct = 100;
    end
    if (!$value$plusargs("prior_valid_pct=%d", prior_valid_pct)) begin
      prior_valid_pct = valid_pct;
    end
    if (!$value$plusargs("first_latency=%d", first_latency)) begin
      first_latency = -1;
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = -1;
    end
    read_files();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // ready stays low until enabled
    repeat (20) @(negedge clk);
    if (next_sample != 0 || next_prior != 0) begin
      $error("beats accepted while disabled");
      errors++;
    end
    regs_rot_enable = 1'b1;

    // reset in mid-traffic, then the whole stream again
    if (reset_at >= 0) begin
      while (next_vector < reset_at) begin
        @(negedge clk);
      end
      repeat ($urandom_range(0, 7)) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      next_sample = 0;
      next_prior = 0;
      next_vector = 0;
      frame_errors = 0;
      skips = 0;
      prior_errors = 0;
      rst_n = 1'b1;
      reset_done = 1'b1;
    end

    while (next_vector < expected.size() || next_sample < samples.size() ||
           next_prior < expected_prior_taken) begin
      @(negedge clk);
    end
    repeat (30) @(negedge clk);

    // beats that no prior job reads wait in the stage
    if (next_prior != expected_prior_taken) begin
      $error("%0d prior beats taken, expected %0d", next_prior, expected_prior_taken);
      errors++;
    end
    if (prior_errors != expected_prior_errors) begin
      $error("%0d prior framing errors, expected %0d", prior_errors, expected_prior_errors);
      errors++;
    end
    if (first_latency >= 0 && first_valid_cycle - first_accept_cycle != first_latency) begin
      $error("first vector %0d cycles after the first sample, expected %0d",
             first_valid_cycle - first_accept_cycle, first_latency);
      errors++;
    end

    if (frame_errors != expected_frame_errors) begin
      $error("%0d framing errors, expected %0d", frame_errors, expected_frame_errors);
      errors++;
    end
    if (skips != expected_skips) begin
      $error("%0d job skips, expected %0d", skips, expected_skips);
      errors++;
    end
    if (rot_disp_valid || bank_state[0] == BANK_READ || bank_state[1] == BANK_READ) begin
      $error("rotation not idle at the end");
      errors++;
    end
    // one RE every 2 cycles, longer gaps only where a job starts
    if (check_rate && long_gaps > job_total) begin
      $error("%0d gaps of more than 2 cycles between samples in %0d jobs", long_gaps, job_total);
      errors++;
    end
    $display(
        "rotate: %0d vectors, %0d framing errors, %0d skips, first vector %0d cycles after the first sample",
        next_vector, frame_errors, skips, first_valid_cycle - first_accept_cycle);
    $display("rotate: %0d samples in %0d cycles, %0d gaps of more than 2 cycles", next_sample,
             last_accept_cycle - first_accept_cycle + 1, long_gaps);
    $display("rotate: %0d prior beats, %0d prior framing errors", next_prior, prior_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
