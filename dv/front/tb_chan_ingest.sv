module tb_chan_ingest
  import anp_pkg::*;
#(
    parameter int RANDOM_JOBS = 150,
    parameter int LAYERS_MAX  = LAYERS_MAX_DEF
);

  localparam int WATCHDOG = 400000;
  localparam int BEATS = beats_per_group(LAYERS_MAX);
  localparam int QR_BEAT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX);

  typedef struct {
    logic [31:0] data;
    logic [15:0] noise;
    bit flag;
    logic [7:0] slot;
    bit tlast;
  } chan_beat_t;

  typedef struct {
    logic [31:0] data;
    int beat;
    logic [15:0] noise;
    int bank;
    int group;
  } qr_beat_t;

  typedef struct {
    int bank;
    desc_t desc;
  } start_t;

  typedef struct {
    int bank;
    int groups;
  } close_t;

  typedef struct packed {
    chan_mark_t mark;
    cfg_t cfg;
    logic [JOB_ID_W-1:0] job_id;
    logic [SLOT_W-1:0] slot;
    logic [NOISE_W-1:0] noise;
    logic [CHAN_DATA_W-1:0] data;
  } stage_beat_t;

  logic clk;
  logic rst_n;
  logic [CHAN_DATA_W-1:0] s_chan_tdata;
  logic [CHAN_USER_W-1:0] s_chan_tuser;
  logic s_chan_tlast;
  logic s_chan_tvalid;
  logic s_chan_tready;
  logic regs_ingest_enable;
  cfg_t regs_ingest_cfg;
  logic [JOB_ID_W-1:0] regs_ingest_job_id;
  logic frame_regs_job_start;
  logic [SLOT_W-1:0] frame_regs_slot;
  chan_mark_t frame_ingest_mark;
  stage_beat_t chan_stage_beat;
  stage_beat_t chan_ingest_beat;
  logic chan_ingest_valid;
  logic ingest_chan_ready;
  logic ingest_chan_enable;
  logic ingest_regs_frame_err;
  bank_state_e [NUM_BANKS-1:0] store_bank_state;
  logic ingest_store_start;
  logic ingest_store_start_bank;
  desc_t ingest_store_desc;
  logic ingest_store_close;
  logic ingest_store_close_bank;
  logic [GCOUNT_W-1:0] ingest_store_groups;
  logic ingest_qr_valid;
  logic qr_ingest_ready;
  cplx16_t ingest_qr_data;
  logic [QR_BEAT_W-1:0] ingest_qr_beat;
  logic [NOISE_W-1:0] ingest_qr_noise;
  mtag_t ingest_qr_tag;

  // port framing, input stage and ingest as the top connects them
  anp_chan_ingest_frame #(
      .LAYERS_MAX(LAYERS_MAX)
  ) u_frame (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_frame_valid      (s_chan_tvalid && s_chan_tready),
      .port_frame_last_group (s_chan_tuser[NOISE_W]),
      .port_frame_slot       (s_chan_tuser[CHAN_USER_W-1-:SLOT_W]),
      .port_frame_last       (s_chan_tlast),
      .regs_frame_group_size (regs_ingest_cfg.group_size),
      .regs_frame_subcarriers(regs_ingest_cfg.subcarriers),
      .frame_regs_job_start  (frame_regs_job_start),
      .frame_regs_slot       (frame_regs_slot),
      .frame_ingest_mark     (frame_ingest_mark)
  );

  assign chan_stage_beat = '{
          mark: frame_ingest_mark,
          cfg: regs_ingest_cfg,
          job_id: regs_ingest_job_id,
          slot: s_chan_tuser[CHAN_USER_W-1-:SLOT_W],
          noise: s_chan_tuser[NOISE_W-1:0],
          data: s_chan_tdata
      };

  // the ingest reads no second beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic chan_stage_behind;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_input_stage #(
      .WIDTH ($bits(stage_beat_t)),
      .DEPTH (2),
      .HELD_W(SLOT_W + NOISE_W + CHAN_DATA_W)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (ingest_chan_enable),
      .in_valid (s_chan_tvalid),
      .in_ready (s_chan_tready),
      .in_data  (chan_stage_beat),
      .out_valid(chan_ingest_valid),
      .out_ready(ingest_chan_ready),
      .out_data  (chan_ingest_beat),
      .out_behind(chan_stage_behind)
  );

  anp_chan_ingest #(
      .LAYERS_MAX(LAYERS_MAX)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_chan_tdata           (chan_ingest_beat.data),
      .s_chan_noise           (chan_ingest_beat.noise),
      .s_chan_slot            (chan_ingest_beat.slot),
      .s_chan_tvalid          (chan_ingest_valid),
      .s_chan_tready          (ingest_chan_ready),
      .frame_ingest_mark      (chan_ingest_beat.mark),
      .frame_ingest_cfg       (chan_ingest_beat.cfg),
      .frame_ingest_job_id    (chan_ingest_beat.job_id),
      .regs_ingest_enable     (regs_ingest_enable),
      .ingest_chan_enable     (ingest_chan_enable),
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

  // stimulus and expectations
  chan_beat_t stimulus[$];
  qr_beat_t expected_beats[$];
  start_t expected_starts[$];
  logic [7:0] expected_port_slots[$];
  close_t expected_closes[$];
  int expected_errors;
  int observed_errors;

  // reference state, one beat at a time
  bit model_open;
  logic [7:0] model_slot;
  bit model_closed;
  logic [7:0] model_closed_slot;
  int model_beat;
  int model_group;
  int model_first;
  bit model_last_group;
  logic [15:0] model_noise;
  bit model_drop;
  int model_bank;
  int model_next_bank;
  int model_jobs;
  int model_group_size;
  int model_subcarriers;

  // store stand-in
  bank_state_e bank_state[NUM_BANKS];
  int bank_timer[NUM_BANKS];
  bit bank_hold;

  int errors;
  int cycle;
  int valid_pct;
  int ready_pct;
  int stall_cycles;
  int beats_accepted;
  int closes_seen;
  int starts_seen;
  logic [7:0] next_slot;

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

  // reference model of the channel framing
  task automatic model_reset();
    model_open = 0;
    model_slot = '0;
    model_closed = 0;
    model_closed_slot = '0;
    model_beat = 0;
    model_group = 0;
    model_first = 0;
    model_last_group = 0;
    model_noise = '0;
    model_drop = 0;
    model_bank = 0;
    model_next_bank = 0;
    model_jobs = 0;
    expected_beats.delete();
    expected_starts.delete();
    expected_port_slots.delete();
    expected_closes.delete();
    expected_errors = 0;
  endtask

  task automatic model_emit(input logic [31:0] data);
    expected_beats.push_back('{data, model_beat, model_noise, model_bank, model_group});
    model_beat++;
  endtask

  task automatic model_close();
    expected_closes.push_back('{model_bank, model_group});
    model_open = 0;
    model_closed = 1;
    model_closed_slot = model_slot;
    model_drop = 0;
  endtask

  task automatic model_group_end(input bit force_close);
    model_beat = 0;
    model_group++;
    model_first += model_group_size;
    if (model_last_group || force_close) begin
      model_close();
    end
  endtask

  task automatic model_pad(input bit force_close);
    while (model_beat < BEATS) begin
      model_emit('0);
    end
    model_group_end(force_close);
  endtask

  task automatic model_take(input chan_beat_t beat);
    bit error;
    bit count_last;
    error = 0;
    forever begin
      if (model_open) begin
        if (beat.slot != model_slot) begin
          expected_errors++;
          if (model_beat != 0) begin
            model_pad(1);
          end else begin
            model_close();
          end
          continue;
        end
        if (model_drop) begin
          if (beat.tlast) begin
            model_drop = 0;
          end
          break;
        end
        if (model_beat == 0) begin
          model_noise = beat.noise;
          count_last = (model_first + model_group_size) >= model_subcarriers;
          model_last_group = beat.flag || count_last;
          if (beat.flag != count_last) begin
            error = 1;
          end
        end
        model_emit(beat.data);
        if (beat.tlast && model_beat != BEATS) begin
          error = 1;
          model_pad(0);
        end else if (model_beat == BEATS) begin
          if (!beat.tlast) begin
            error = 1;
            model_drop = 1;
          end
          model_group_end(0);
        end
        break;
      end else begin
        if (model_closed && beat.slot == model_closed_slot) begin
          error = 1;
          break;
        end
        model_open = 1;
        model_slot = beat.slot;
        model_bank = model_next_bank;
        model_next_bank ^= 1;
        expected_starts.push_back('{model_bank, '{regs_ingest_cfg, JOB_ID_W'(model_jobs), beat.slot}
                                  });
        expected_port_slots.push_back(beat.slot);
        model_jobs++;
        model_group = 0;
        model_first = 0;
        model_beat = 0;
        model_group_size = int'(regs_ingest_cfg.group_size);
        model_subcarriers = int'(regs_ingest_cfg.subcarriers);
      end
    end
    expected_errors += error;
  endtask

  // stimulus builders
  task automatic push_beat(input logic [7:0] slot, input logic [15:0] noise, input bit flag,
                           input bit tlast);
    chan_beat_t beat;
    beat.data  = $urandom();
    beat.noise = noise;
    beat.flag  = flag;
    beat.slot  = slot;
    beat.tlast = tlast;
    stimulus.push_back(beat);
    model_take(beat);
  endtask

  // a group of count beats with tlast on beat last_at, or on none when negative
  task automatic push_group(input logic [7:0] slot, input bit flag, input int count,
                            input int last_at);
    logic [15:0] noise;
    noise = $urandom();
    for (int beat = 0; beat < count; beat++) begin
      push_beat(slot, (beat == 0) ? noise : 16'($urandom()), flag, beat == last_at);
    end
  endtask

  task automatic push_job(input logic [7:0] slot, input int groups);
    for (int group = 0; group < groups; group++) begin
      push_group(slot, group == groups - 1, BEATS, BEATS - 1);
    end
  endtask

  function automatic int groups_of(input cfg_t cfg);
    int groups;
    groups = 0;
    for (int first = 0; first < int'(cfg.subcarriers); first += int'(cfg.group_size)) begin
      groups++;
    end
    return groups;
  endfunction

  task automatic set_cfg(input int group_size, input int subcarriers);
    cfg_t cfg;
    for (int index = 0; index < $bits(cfg_t); index += 16) begin
      cfg[index+:16] = 16'($urandom());
    end
    cfg.group_size  = GSIZE_W'(group_size);
    cfg.subcarriers = SUBC_W'(subcarriers);
    @(negedge clk);
    regs_ingest_cfg = cfg;
  endtask

  function automatic logic [7:0] new_slot();
    next_slot += 8'd1;
    return next_slot;
  endfunction

  // driver
  initial begin
    s_chan_tvalid = 1'b0;
    s_chan_tdata  = '0;
    s_chan_tuser  = '0;
    s_chan_tlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        s_chan_tvalid <= 1'b0;
      end else if (s_chan_tvalid && s_chan_tready) begin
        void'(stimulus.pop_front());
        beats_accepted++;
        s_chan_tvalid <= 1'b0;
      end
      #1;
      if (rst_n && stimulus.size() > 0 && (s_chan_tvalid || $urandom_range(
              0, 99
          ) < valid_pct)) begin
        s_chan_tvalid <= 1'b1;
        s_chan_tdata  <= stimulus[0].data;
        s_chan_tuser  <= {stimulus[0].slot, stimulus[0].flag, stimulus[0].noise};
        s_chan_tlast  <= stimulus[0].tlast;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_chan_tvalid && !s_chan_tready) begin
      stall_cycles++;
    end
  end

  // qr side
  always @(posedge clk) begin
    qr_ingest_ready <= ($urandom_range(0, 99) < ready_pct);
    if (rst_n && ingest_qr_valid && qr_ingest_ready) begin
      if (expected_beats.size() == 0) begin
        $error("cycle %0d unexpected qr beat", cycle);
        errors++;
      end else begin
        qr_beat_t expected;
        expected = expected_beats.pop_front();
        if (ingest_qr_data !== expected.data || int'(ingest_qr_beat) != expected.beat ||
            ingest_qr_noise !== expected.noise || int'(ingest_qr_tag.bank) != expected.bank ||
            int'(ingest_qr_tag.group) != expected.group) begin
          $error(
              "cycle %0d qr beat %h b%0d n%h bank %0d group %0d, expected %h b%0d n%h bank %0d group %0d",
              cycle, ingest_qr_data, ingest_qr_beat, ingest_qr_noise, ingest_qr_tag.bank,
              ingest_qr_tag.group, expected.data, expected.beat, expected.noise, expected.bank,
              expected.group);
          errors++;
        end
      end
    end
  end

  // start and close messages, store stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_state[bank] <= BANK_FREE;
        bank_timer[bank] <= 0;
      end
      regs_ingest_job_id <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_timer[bank] > 0) begin
          bank_timer[bank] <= bank_timer[bank] - 1;
        end else if (bank_state[bank] == BANK_READY && !bank_hold) begin
          bank_state[bank] <= BANK_FREE;
        end
      end
      if (ingest_regs_frame_err) begin
        observed_errors++;
      end
      if (frame_regs_job_start) begin
        regs_ingest_job_id <= regs_ingest_job_id + 1'b1;
        if (expected_port_slots.size() == 0) begin
          $error("cycle %0d unexpected job start at the port", cycle);
          errors++;
        end else if (frame_regs_slot !== expected_port_slots.pop_front()) begin
          $error("cycle %0d job start at the port with slot %0d", cycle, frame_regs_slot);
          errors++;
        end
      end
      if (ingest_store_start) begin
        starts_seen++;
        bank_state[ingest_store_start_bank] <= BANK_FILL;
        if (expected_starts.size() == 0) begin
          $error("cycle %0d unexpected job start", cycle);
          errors++;
        end else begin
          start_t expected;
          expected = expected_starts.pop_front();
          if (int'(ingest_store_start_bank) != expected.bank ||
              ingest_store_desc !== expected.desc) begin
            $error(
                "cycle %0d job start bank %0d slot %0d id %0d, expected bank %0d slot %0d id %0d",
                cycle, ingest_store_start_bank, ingest_store_desc.slot, ingest_store_desc.job_id,
                expected.bank, expected.desc.slot, expected.desc.job_id);
            errors++;
          end
        end
      end
      if (ingest_store_close) begin
        closes_seen++;
        bank_state[ingest_store_close_bank] <= BANK_READY;
        bank_timer[ingest_store_close_bank] <= $urandom_range(1, 6);
        if (expected_closes.size() == 0) begin
          $error("cycle %0d unexpected close", cycle);
          errors++;
        end else begin
          close_t expected;
          expected = expected_closes.pop_front();
          if (int'(ingest_store_close_bank) != expected.bank ||
              int'(ingest_store_groups) != expected.groups) begin
            $error("cycle %0d close bank %0d groups %0d, expected bank %0d groups %0d", cycle,
                   ingest_store_close_bank, ingest_store_groups, expected.bank, expected.groups);
            errors++;
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      store_bank_state[bank] = bank_state[bank];
    end
  end

  // wait for the stimulus to drain and compare the error count
  task automatic drain(input string name);
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (stimulus.size() == 0 && !s_chan_tvalid && expected_beats.size() == 0 &&
          expected_closes.size() == 0 && expected_starts.size() == 0 &&
          expected_port_slots.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (observed_errors != expected_errors) begin
      $error("%s: %0d framing errors, expected %0d", name, observed_errors, expected_errors);
      errors++;
    end
    $display("cycle %0d %s done", cycle, name);
    observed_errors = 0;
    expected_errors = 0;
  endtask

  task automatic clean_job(input string name);
    push_job(new_slot(), groups_of(regs_ingest_cfg));
    drain(name);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    stimulus.delete();
    model_reset();
    observed_errors = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic random_jobs(input int jobs);
    for (int job = 0; job < jobs; job++) begin
      int groups;
      logic [7:0] slot;
      set_cfg($urandom_range(1, 12), $urandom_range(1, 60));
      groups = groups_of(regs_ingest_cfg);
      slot   = new_slot();
      for (int group = 0; group < groups; group++) begin
        case ($urandom_range(
            0, 19
        ))
          0: push_group(slot, group == groups - 1, $urandom_range(1, BEATS - 1), -2);
          1: push_group(slot, group == groups - 1, $urandom_range(1, BEATS - 1), 99);
          2: push_group(slot, group == groups - 1, $urandom_range(BEATS + 1, BEATS + 8), 99);
          3: push_group(slot, 1'b1, BEATS, BEATS - 1);
          4: push_group(slot, 1'b0, BEATS, BEATS - 1);
          5: push_group(slot, group == groups - 1, $urandom_range(0, BEATS - 1), -1);
          6: push_group(slot + 8'd200, group == groups - 1, BEATS, BEATS - 1);
          default: push_group(slot, group == groups - 1, BEATS, BEATS - 1);
        endcase
      end
      if ($urandom_range(0, 9) == 0) begin
        push_group(slot, 1'b0, $urandom_range(1, 8), 99);
      end
      // let the queue run down now and then so the cfg change lands between jobs
      while (stimulus.size() > 0) begin
        @(posedge clk);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    errors = 0;
    observed_errors = 0;
    stall_cycles = 0;
    beats_accepted = 0;
    closes_seen = 0;
    starts_seen = 0;
    next_slot = 8'd20;
    bank_hold = 1'b0;
    valid_pct = 80;
    ready_pct = 80;
    regs_ingest_enable = 1'b0;
    set_cfg(12, 36);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // ready stays low until enabled
    push_job(new_slot(), 3);
    repeat (30) @(posedge clk);
    if (beats_accepted != 0) begin
      $error("beats accepted while disabled");
      errors++;
    end
    @(negedge clk);
    regs_ingest_enable = 1'b1;
    drain("enable");

    // every framing row, each followed by a clean job
    next_slot = new_slot();
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    push_group(next_slot, 1'b0, 20, 19);
    push_group(next_slot, 1'b1, BEATS, BEATS - 1);
    drain("early tlast");
    clean_job("after early tlast");

    next_slot = new_slot();
    push_group(next_slot, 1'b0, 1, 0);
    push_group(next_slot, 1'b0, BEATS + 3, BEATS + 2);
    push_group(next_slot, 1'b1, BEATS, BEATS - 1);
    drain("missing tlast");
    clean_job("after missing tlast");

    next_slot = new_slot();
    push_group(next_slot, 1'b1, BEATS, BEATS - 1);
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    drain("early last-group flag");
    clean_job("after early flag");

    next_slot = new_slot();
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    drain("missing last-group flag");
    clean_job("after missing flag");

    next_slot = new_slot();
    push_job(next_slot, 3);
    for (int beat = 0; beat < 5; beat++) begin
      push_beat(next_slot, 16'h1234, 1'b0, beat == 4);
    end
    drain("stale slot");
    clean_job("after stale slot");

    next_slot = new_slot();
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    push_group(next_slot, 1'b0, 10, -1);
    push_job(new_slot(), 3);
    drain("slot change in a group");
    clean_job("after slot change in a group");

    next_slot = new_slot();
    push_group(next_slot, 1'b0, BEATS, BEATS - 1);
    push_job(new_slot(), 3);
    drain("slot change between groups");
    clean_job("after slot change between groups");

    // the default build's group length is short and long in the 8-layer build
    if (BEATS > 32) begin
      next_slot = new_slot();
      push_group(next_slot, 1'b0, 32, 31);
      push_group(next_slot, 1'b0, BEATS, BEATS - 1);
      push_group(next_slot, 1'b1, BEATS, BEATS - 1);
      drain("tlast on beat 31");
      clean_job("after tlast on beat 31");

      next_slot = new_slot();
      push_group(next_slot, 1'b0, BEATS - 1, BEATS - 2);
      push_group(next_slot, 1'b0, BEATS + 32, BEATS + 31);
      push_group(next_slot, 1'b1, BEATS, BEATS - 1);
      drain("tlast on beat 62, then on beat 95");
      clean_job("after tlast on beat 62");

      next_slot = new_slot();
      push_group(next_slot, 1'b0, BEATS, BEATS - 1);
      push_group(next_slot, 1'b0, 40, -1);
      push_job(new_slot(), 3);
      drain("slot change at beat 40");
      clean_job("after slot change at beat 40");

      next_slot = new_slot();
      push_group(next_slot, 1'b0, BEATS + 4, -1);
      push_job(new_slot(), 2);
      drain("slot change while dropping");
      clean_job("after slot change while dropping");
    end

    // next bank held busy: the slot change is held until it frees
    @(negedge clk);
    bank_hold = 1'b1;
    push_job(new_slot(), 3);
    push_job(new_slot(), 3);
    next_slot = new_slot();
    push_group(next_slot, 1'b0, 5, -1);
    push_job(new_slot(), 3);
    while (stimulus.size() > 5 + 3 * BEATS) begin
      @(posedge clk);
    end
    begin
      int starts_before;
      int accepted_before;
      starts_before = starts_seen;
      repeat (60) @(posedge clk);
      accepted_before = beats_accepted;
      repeat (60) @(posedge clk);
      if (starts_seen != starts_before || beats_accepted != accepted_before || s_chan_tready) begin
        $error("beats accepted while the next bank was not FREE");
        errors++;
      end
    end
    @(negedge clk);
    bank_hold = 1'b0;
    drain("busy banks");

    // back-to-back one-group jobs at full rate
    set_cfg(12, 12);
    @(negedge clk);
    valid_pct = 100;
    ready_pct = 100;
    repeat (5) @(posedge clk);
    stall_cycles = 0;
    for (int job = 0; job < 12; job++) begin
      push_job(new_slot(), 1);
    end
    drain("short jobs");
    if (stall_cycles != 0) begin
      $error("short jobs stalled s_chan for %0d cycles", stall_cycles);
      errors++;
    end

    // random traffic with a reset in the middle
    valid_pct = 70;
    ready_pct = 60;
    random_jobs(RANDOM_JOBS / 2);
    repeat ($urandom_range(1, 40)) @(posedge clk);
    apply_reset();
    set_cfg(12, 36);
    clean_job("after reset");
    random_jobs(RANDOM_JOBS / 2);
    drain("random");
    set_cfg(5, 23);
    clean_job("final");

    $display("ingest: %0d beats, %0d jobs started, %0d closed", beats_accepted, starts_seen,
             closes_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
