module tb_regs
  import anp_pkg::*;
  import tb_regs_pkg::*;
#(
    parameter int NUM_LANES       = NUM_LANES_DEF,
    parameter bit SOFT_OUTPUT     = SOFT_OUTPUT_DEF,
    parameter bit QAM256          = QAM256_DEF,
    parameter bit QAM1024         = QAM1024_DEF,
    parameter int LAYERS_MAX      = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT     = PRIOR_INPUT_DEF,
    parameter int KMAX            = KMAX_DEF,
    parameter int LLR_W           = LLR_W_DEF,
    parameter int GROUPS_PER_BANK = GROUPS_PER_BANK_DEF
);

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CLIP_MAX = (2 ** (LLR_W - 1)) - 1;
  localparam bit DEFAULT_BUILD = (NUM_LANES == 2) && SOFT_OUTPUT && QAM256 && (KMAX == 32)
      && (LLR_W == 8) && (GROUPS_PER_BANK == 1024) && (LAYERS_MAX == 4);
  localparam bit SMALL_BUILD = (NUM_LANES == 1) && !SOFT_OUTPUT && !QAM256 && (KMAX == 8)
      && (LLR_W == 5) && (GROUPS_PER_BANK == 256) && (LAYERS_MAX == 4);

  logic                        clk;
  logic                        rst_n;
  logic        [         11:0] paddr;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic        [         31:0] pwdata;
  logic        [          3:0] pstrb;
  logic        [         31:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        regs_ingest_enable;
  logic                        regs_rot_enable;
  cfg_t                        regs_ingest_cfg;
  logic        [ JOB_ID_W-1:0] regs_ingest_job_id;
  pulses_t                     pulses;
  bank_state_e [NUM_BANKS-1:0] bank_state;
  logic                        irq;
  logic                        check_enable;
  int                          model_errors;

  int                          errors;
  string                       test_name;
  logic                        enable_bit;
  logic        [         31:0] cfg3_written;
  logic        [         31:0] cfg4_written;
  desc_t                       started_jobs       [$];

  anp_regs #(
      .NUM_LANES      (NUM_LANES),
      .SOFT_OUTPUT    (SOFT_OUTPUT),
      .QAM256         (QAM256),
      .QAM1024        (QAM1024),
      .LAYERS_MAX     (LAYERS_MAX),
      .PRIOR_INPUT    (PRIOR_INPUT),
      .KMAX           (KMAX),
      .LLR_W          (LLR_W),
      .GROUPS_PER_BANK(GROUPS_PER_BANK)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .regs_ingest_enable   (regs_ingest_enable),
      .regs_rot_enable      (regs_rot_enable),
      .regs_ingest_cfg      (regs_ingest_cfg),
      .regs_ingest_job_id   (regs_ingest_job_id),
      .ingest_regs_job_start(pulses.job_start),
      .ingest_regs_slot     (pulses.slot),
      .ingest_regs_frame_err(pulses.chan_frame),
      .rot_regs_frame_err   (pulses.samp_frame),
      .rot_regs_job_skip    (pulses.job_skip),
      .rot_regs_prior_err   (pulses.prior_err),
      .pack_regs_stat_valid (pulses.stat_valid),
      .pack_regs_stat_job_id(pulses.stat_job_id),
      .pack_regs_stat_clip  (pulses.stat_clip),
      .pack_regs_stat_sat   (pulses.stat_sat),
      .store_regs_bank_state(bank_state),
      .irq                  (irq)
  );

  tb_regs_model #(
      .NUM_LANES      (NUM_LANES),
      .SOFT_OUTPUT    (SOFT_OUTPUT),
      .QAM256         (QAM256),
      .QAM1024        (QAM1024),
      .LAYERS_MAX     (LAYERS_MAX),
      .PRIOR_INPUT    (PRIOR_INPUT),
      .KMAX           (KMAX),
      .LLR_W          (LLR_W),
      .GROUPS_PER_BANK(GROUPS_PER_BANK)
  ) u_model (
      .clk                  (clk),
      .rst_n                (rst_n),
      .check_enable         (check_enable),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .regs_ingest_enable   (regs_ingest_enable),
      .regs_rot_enable      (regs_rot_enable),
      .regs_ingest_cfg      (regs_ingest_cfg),
      .regs_ingest_job_id   (regs_ingest_job_id),
      .pulses               (pulses),
      .store_regs_bank_state(bank_state),
      .irq                  (irq),
      .errors               (model_errors)
  );

  // clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired in %s", test_name);
  end

  // descriptors as the ingest would write them
  always @(posedge clk) begin
    if (rst_n && pulses.job_start) begin
      started_jobs.push_back('{cfg: regs_ingest_cfg, job_id: regs_ingest_job_id,
                             slot: pulses.slot});
    end
  end

  // checks
  task automatic fail(string message);
    $error("%0t %s: %s", $time, test_name, message);
    errors++;
  endtask

  task automatic expect_value(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s is %0h, expected %0h", what, seen, expected));
    end
  endtask

  // drive helpers, every input changes at the falling edge
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
      pulses <= '0;
    end
  endtask

  task automatic apb_transfer(input logic write, input logic [11:0] address,
                              input logic [31:0] data, input logic [3:0] strobe,
                              input pulses_t access_pulses, output logic [31:0] read_data,
                              output logic error, output int waits);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    paddr <= address;
    pwrite <= write;
    pwdata <= write ? data : $urandom();
    pstrb <= write ? strobe : 4'h0;
    pulses <= '0;
    @(negedge clk);
    penable <= 1'b1;
    pulses  <= access_pulses;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      @(negedge clk);
      pulses <= '0;
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pulses <= '0;
  endtask

  task automatic write_with(logic [11:0] address, logic [31:0] data, logic [3:0] strobe,
                            pulses_t access_pulses);
    logic [31:0] read_data;
    logic error;
    int waits;
    apb_transfer(1'b1, address, data, strobe, access_pulses, read_data, error, waits);
    if (error) fail($sformatf("write of %03h gave pslverr", address));
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data);
    write_with(address, data, 4'hF, '0);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    logic error;
    int   waits;
    apb_transfer(1'b0, address, '0, 4'h0, '0, data, error, waits);
    if (error) fail($sformatf("read of %03h gave pslverr", address));
  endtask

  task automatic read_expect(logic [11:0] address, logic [31:0] expected, logic [31:0] care = '1);
    logic [31:0] data;
    read_reg(address, data);
    if ((data & care) !== (expected & care)) begin
      fail($sformatf(
           "read of %03h gave %08h, expected %08h (mask %08h)", address, data, expected, care));
    end
  endtask

  task automatic pulse(pulses_t event_pulses);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pulses <= event_pulses;
    @(negedge clk);
    pulses <= '0;
  endtask

  function automatic pulses_t start_pulse(logic [7:0] slot);
    pulses_t event_pulses;
    event_pulses = '0;
    event_pulses.job_start = 1'b1;
    event_pulses.slot = slot;
    return event_pulses;
  endfunction

  function automatic pulses_t push_pulse(logic [7:0] job_id, clip_count_t clip, logic [23:0] sat);
    pulses_t event_pulses;
    event_pulses = '0;
    event_pulses.stat_valid = 1'b1;
    event_pulses.stat_job_id = job_id;
    event_pulses.stat_clip = clip;
    event_pulses.stat_sat = sat;
    return event_pulses;
  endfunction

  // the hardware source of one IRQ_STATUS bit, except COMMIT_ERR and STATS_OVF
  function automatic pulses_t irq_source(logic [6:0] irq_bit);
    pulses_t event_pulses;
    event_pulses = '0;
    event_pulses.chan_frame = (irq_bit == IRQ_CHAN_FRAME);
    event_pulses.samp_frame = (irq_bit == IRQ_SAMP_FRAME);
    event_pulses.job_skip = (irq_bit == IRQ_JOB_SKIPPED);
    if (irq_bit == IRQ_JOB_DONE) event_pulses = push_pulse(8'h5A, 24'd1, 24'd2);
    return event_pulses;
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pulses <= '0;
    #2 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    enable_bit   = 1'b0;
    cfg3_written = '0;
    cfg4_written = '0;
    started_jobs.delete();
    idle(2);
  endtask

  // configuration helpers
  function automatic cfg_words_t good_cfg();
    cfg_words_t words;
    int k;
    int subcarriers;
    k = (KMAX >= 16) ? 16 : KMAX;
    subcarriers = (4 * GROUPS_PER_BANK >= 3276) ? 3276 : 4 * GROUPS_PER_BANK;
    words.cfg0 = make_cfg0(4, 8, QAM256 ? 8'b11_10_01_00 : 8'b10_10_01_00, k, 4, 0);
    words.cfg1 = make_cfg1(subcarriers, 14);
    words.cfg2 = make_cfg2(16, (CLIP_MAX > 63) ? 63 : CLIP_MAX);
    words.cfg3 = '0;
    words.cfg4 = '0;
    return words;
  endfunction

  function automatic cfg_words_t cfg_with_k(cfg_words_t words, int k);
    words.cfg0[21:16] = 6'(k);
    return words;
  endfunction

  task automatic write_cfg3(logic [31:0] word);
    write_reg(ADDR_CFG3, word);
    cfg3_written = word & CFG3_BITS;
  endtask

  task automatic write_cfg4(logic [31:0] word);
    write_reg(ADDR_CFG4, word);
    cfg4_written = word & CFG4_BITS;
  endtask

  // CFG3 and CFG4 are written only when they change, so a sequence with both at zero is that of
  // release 1.0
  task automatic write_shadow(cfg_words_t words);
    write_reg(ADDR_CFG0, words.cfg0);
    write_reg(ADDR_CFG1, words.cfg1);
    write_reg(ADDR_CFG2, words.cfg2);
    if (words.cfg3 !== cfg3_written) write_cfg3(words.cfg3);
    if (words.cfg4 !== cfg4_written) write_cfg4(words.cfg4);
  endtask

  task automatic set_enable(logic value);
    enable_bit = value;
    write_reg(ADDR_CTRL, {30'b0, 1'b0, value});
  endtask

  task automatic commit(pulses_t access_pulses = '0);
    write_with(ADDR_CTRL, {30'b0, 1'b1, enable_bit}, 4'h1, access_pulses);
  endtask

  task automatic clear_irq(logic [7:0] bits);
    write_reg(ADDR_IRQ_STATUS, {24'b0, bits});
  endtask

  task automatic expect_cfg(string what, cfg_words_t words);
    @(negedge clk);
    if (regs_ingest_cfg !== words_to_cfg(words, QAM1024, LAYERS_MAX, PRIOR_INPUT)) begin
      fail($sformatf(
           "%s: regs_ingest_cfg %0h, expected %0h",
           what,
           regs_ingest_cfg,
           words_to_cfg(
               words, QAM1024, LAYERS_MAX, PRIOR_INPUT
           )
           ));
    end
  endtask

  task automatic expect_started(string what, int count, cfg_words_t words, int job_id,
                                logic [7:0] slot);
    desc_t record;
    if (started_jobs.size() != count) begin
      fail($sformatf("%s: %0d jobs recorded, expected %0d", what, started_jobs.size(), count));
      return;
    end
    record = started_jobs[count-1];
    if (record.cfg !== words_to_cfg(words, QAM1024, LAYERS_MAX, PRIOR_INPUT)) begin
      fail($sformatf(
           "%s: job took %0h, expected %0h", what, record.cfg, words_to_cfg(words, QAM1024, LAYERS_MAX, PRIOR_INPUT)));
    end
    expect_value({what, " job id"}, 64'(record.job_id), 64'(job_id));
    expect_value({what, " slot"}, 64'(record.slot), 64'(slot));
  endtask

  // register contents right after reset
  task automatic check_reset_values();
    read_expect(ADDR_ID, ID_VALUE);
    read_expect(ADDR_BUILD, build_word(NUM_LANES, SOFT_OUTPUT, QAM256, LLR_W, KMAX, GROUPS_PER_BANK
                ));
    read_expect(ADDR_CTRL, 32'h0);
    read_expect(ADDR_STATUS, {26'b0, bank_state[1], bank_state[0], 2'b00});
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    read_expect(ADDR_IRQ_ENABLE, 32'h0);
    read_expect(ADDR_COMMIT_ERR, 32'h0);
    read_expect(ADDR_JOB_INFO, 32'h0);
    read_expect(ADDR_CFG0, 32'h0);
    read_expect(ADDR_CFG1, 32'h0);
    read_expect(ADDR_CFG2, 32'h0);
    read_expect(ADDR_CFG3, 32'h0);
    read_expect(ADDR_BUILD1, build1_word(QAM1024, LAYERS_MAX, PRIOR_INPUT));
    read_expect(ADDR_CFG4, 32'h0);
    read_expect(ADDR_STAT_JOB, 32'h0, 32'h100);
    read_expect(ADDR_STAT_POP, 32'h0);
    expect_value("regs_ingest_enable", 64'(regs_ingest_enable), 64'(0));
    expect_value("regs_rot_enable", 64'(regs_rot_enable), 64'(0));
    expect_value("regs_ingest_job_id", 64'(regs_ingest_job_id), 64'(0));
    expect_value("irq", 64'(irq), 64'(0));
  endtask

  function automatic reasons_t rule_reasons(cfg_words_t words);
    return commit_reasons(words, KMAX, QAM256, QAM1024, SOFT_OUTPUT, LLR_W, GROUPS_PER_BANK,
                          LAYERS_MAX, PRIOR_INPUT);
  endfunction

  // refused and accepted commits
  task automatic commit_expect(string name, cfg_words_t words, reasons_t expected,
                               inout cfg_words_t pending, inout logic armed,
                               inout reasons_t last_refused);
    reasons_t reasons;
    reasons = rule_reasons(words);
    if (reasons !== expected)
      fail($sformatf("%s: table %03h against rule %03h", name, expected, reasons));

    clear_irq(IRQ_COMMIT_ERR);
    write_shadow(words);
    commit();
    if (expected == '0) begin
      pending = words;
      armed   = 1'b1;
    end else begin
      last_refused = expected;
    end
    read_expect(ADDR_COMMIT_ERR, {21'b0, last_refused});
    read_expect(ADDR_IRQ_STATUS, (expected != '0) ? 32'(IRQ_COMMIT_ERR) : 32'h0);
    read_expect(ADDR_STATUS, {30'b0, armed ? 2'b11 : 2'b10}, 32'h3);
    if (armed) expect_cfg(name, pending);
  endtask

  task automatic commit_case(string name, cfg_words_t words, reasons_t expected_default,
                             reasons_t expected_small, inout cfg_words_t pending, inout logic armed,
                             inout reasons_t last_refused);
    reasons_t expected;
    expected = rule_reasons(words);
    if (DEFAULT_BUILD) expected = expected_default;
    if (SMALL_BUILD) expected = expected_small;
    commit_expect(name, words, expected, pending, armed, last_refused);
  endtask

  task automatic test_commit();
    cfg_words_t base;
    cfg_words_t words;
    cfg_words_t pending;
    logic armed;
    reasons_t last_refused;
    reasons_t any_qam256;

    base = good_cfg();
    pending = '0;
    armed = 1'b0;
    last_refused = '0;

    // refused with nothing armed keeps CONFIGURED low
    write_shadow(cfg_with_k(base, 0));
    commit();
    read_expect(ADDR_STATUS, 32'h0, 32'h3);
    read_expect(ADDR_COMMIT_ERR, {21'b0, ERR_K});
    clear_irq(IRQ_COMMIT_ERR);
    last_refused = ERR_K;

    commit_case("base", base, 8'h00, 8'h00, pending, armed, last_refused);

    // K
    commit_case("k 0", cfg_with_k(base, 0), ERR_K, ERR_K, pending, armed, last_refused);
    commit_case("k kmax", cfg_with_k(base, KMAX), 8'h00, 8'h00, pending, armed, last_refused);
    commit_case("k kmax+1", cfg_with_k(base, KMAX + 1), ERR_K, ERR_K, pending, armed, last_refused);
    commit_case("k 1", cfg_with_k(base, 1), 8'h00, 8'h00, pending, armed, last_refused);
    commit_case("k 63", cfg_with_k(base, 63), ERR_K, ERR_K, pending, armed, last_refused);

    // layers and antennas
    words = base;
    words.cfg0[2:0] = 3'd0;
    commit_case("layers 0", words, ERR_DIMENSIONS, ERR_DIMENSIONS, pending, armed, last_refused);
    words.cfg0[2:0] = 3'd5;
    commit_case("layers 5", words, ERR_DIMENSIONS, ERR_DIMENSIONS, pending, armed, last_refused);
    words = base;
    words.cfg0[7:4] = 4'd9;
    commit_case("antennas 9", words, ERR_DIMENSIONS, ERR_DIMENSIONS, pending, armed, last_refused);
    words.cfg0[7:4] = 4'd0;
    commit_case("antennas 0", words, ERR_DIMENSIONS | ERR_LAYERS_ANTENNAS,
                ERR_DIMENSIONS | ERR_LAYERS_ANTENNAS, pending, armed, last_refused);
    words.cfg0[7:4] = 4'd3;
    commit_case("layers above antennas", words, ERR_LAYERS_ANTENNAS, ERR_LAYERS_ANTENNAS, pending,
                armed, last_refused);
    words.cfg0[7:4] = 4'd4;
    commit_case("layers equal antennas", words, 8'h00, 8'h00, pending, armed, last_refused);
    words.cfg0[2:0] = 3'd1;
    words.cfg0[7:4] = 4'd1;
    commit_case("one by one", words, 8'h00, 8'h00, pending, armed, last_refused);

    // 256-QAM on used and unused layers
    words = base;
    words.cfg0[9:8] = 2'd3;
    any_qam256 = QAM256 ? 8'h00 : ERR_QAM256;
    commit_case("256-qam layer 0", words, 8'h00, ERR_QAM256, pending, armed, last_refused);
    words = base;
    words.cfg0[2:0] = 3'd2;
    words.cfg0[15:12] = 4'b11_11;
    commit_case("256-qam unused layers", words, 8'h00, 8'h00, pending, armed, last_refused);
    words.cfg0[2:0] = 3'd3;
    commit_case("256-qam layer 2 used", words, any_qam256, ERR_QAM256, pending, armed,
                last_refused);

    // group size
    words = base;
    words.cfg0[27:24] = 4'd0;
    commit_case("group size 0", words, ERR_GROUP_SIZE | ERR_GROUP_LIMIT,
                ERR_GROUP_SIZE | ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg0[27:24] = 4'd13;
    commit_case("group size 13", words, ERR_GROUP_SIZE, ERR_GROUP_SIZE, pending, armed,
                last_refused);
    words.cfg0[27:24] = 4'd15;
    commit_case("group size 15", words, ERR_GROUP_SIZE, ERR_GROUP_SIZE, pending, armed,
                last_refused);
    words.cfg0[27:24] = 4'd12;
    commit_case("group size 12", words, 8'h00, 8'h00, pending, armed, last_refused);

    // zero sizes
    words = base;
    words.cfg1[11:0] = 12'd0;
    commit_case("subcarriers 0", words, ERR_SIZE_ZERO, ERR_SIZE_ZERO, pending, armed, last_refused);
    words = base;
    words.cfg1[23:16] = 8'd0;
    commit_case("symbols 0", words, ERR_SIZE_ZERO, ERR_SIZE_ZERO, pending, armed, last_refused);

    // group limit, 1,092 groups of 3 do not fit 1,024
    words = base;
    words.cfg0[27:24] = 4'd3;
    words.cfg1[11:0] = 12'd3276;
    commit_case("3276 at size 3", words, ERR_GROUP_LIMIT, ERR_GROUP_LIMIT, pending, armed,
                last_refused);
    words.cfg1[11:0] = 12'd3072;
    commit_case("3072 at size 3", words, 8'h00, ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg1[11:0] = 12'd3073;
    commit_case("3073 at size 3", words, ERR_GROUP_LIMIT, ERR_GROUP_LIMIT, pending, armed,
                last_refused);
    words.cfg0[27:24] = 4'd4;
    words.cfg1[11:0]  = 12'd3276;
    commit_case("3276 at size 4", words, 8'h00, ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg1[11:0] = 12'd4095;
    commit_case("4095 at size 4", words, 8'h00, ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg1[11:0] = 12'd1024;
    commit_case("1024 at size 4", words, 8'h00, 8'h00, pending, armed, last_refused);
    words.cfg1[11:0] = 12'd1025;
    commit_case("1025 at size 4", words, 8'h00, ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg0[27:24] = 4'd1;
    words.cfg1[11:0]  = 12'd1024;
    commit_case("1024 at size 1", words, 8'h00, ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg1[11:0] = 12'd1025;
    commit_case("1025 at size 1", words, ERR_GROUP_LIMIT, ERR_GROUP_LIMIT, pending, armed,
                last_refused);
    words.cfg1[11:0] = 12'd256;
    commit_case("256 at size 1", words, 8'h00, 8'h00, pending, armed, last_refused);
    words.cfg1[11:0] = 12'd257;
    commit_case("257 at size 1", words, 8'h00, ERR_GROUP_LIMIT, pending, armed, last_refused);

    // 4096 does not fit the 12-bit field and reads back as zero subcarriers
    words = base;
    write_reg(ADDR_CFG1, 32'h000E_1000);
    read_expect(ADDR_CFG1, 32'h000E_0000);
    words.cfg1 = 32'h000E_0000;
    commit_case("4096 at size 4", words, ERR_SIZE_ZERO, ERR_SIZE_ZERO, pending, armed,
                last_refused);

    // llr clip
    words = base;
    words.cfg2[14:8] = 7'd0;
    commit_case("clip 0", words, ERR_LLR_CLIP, 8'h00, pending, armed, last_refused);
    words.cfg2[14:8] = 7'(CLIP_MAX);
    commit_case("clip max", words, 8'h00, 8'h00, pending, armed, last_refused);
    if (CLIP_MAX < 127) begin
      words.cfg2[14:8] = 7'(CLIP_MAX + 1);
      commit_case("clip max+1", words, 8'h00, 8'h00, pending, armed, last_refused);
    end
    words.cfg2[14:8] = 7'd127;
    commit_case("clip 127", words, 8'h00, 8'h00, pending, armed, last_refused);

    // several reasons at once
    commit_case(
        "all zero", '0, ERR_K | ERR_DIMENSIONS | ERR_GROUP_SIZE | ERR_SIZE_ZERO | ERR_LLR_CLIP,
        ERR_K | ERR_DIMENSIONS | ERR_GROUP_SIZE | ERR_SIZE_ZERO, pending, armed, last_refused);
    words = base;
    words.cfg0 = make_cfg0(5, 3, 8'hFF, 40, 4, 1);
    commit_case("k, layers, antennas", words, ERR_K | ERR_DIMENSIONS | ERR_LAYERS_ANTENNAS,
                ERR_K | ERR_DIMENSIONS | ERR_LAYERS_ANTENNAS | ERR_QAM256, pending, armed,
                last_refused);
    words = base;
    words.cfg0 = make_cfg0(4, 8, 8'hC0, 0, 3, 0);
    words.cfg1 = make_cfg1(3276, 0);
    words.cfg2 = make_cfg2(16, 0);
    commit_case("k, sizes, limit, clip", words,
                ERR_K | ERR_SIZE_ZERO | ERR_GROUP_LIMIT | ERR_LLR_CLIP,
                ERR_K | ERR_QAM256 | ERR_SIZE_ZERO | ERR_GROUP_LIMIT, pending, armed, last_refused);
    words.cfg0 = make_cfg0(7, 15, 8'hFF, 63, 14, 1);
    words.cfg1 = make_cfg1(4095, 255);
    words.cfg2 = make_cfg2(255, 127);
    commit_case("all fields high", words, ERR_K | ERR_DIMENSIONS | ERR_GROUP_SIZE,
                ERR_K | ERR_DIMENSIONS | ERR_QAM256 | ERR_GROUP_SIZE | ERR_GROUP_LIMIT, pending,
                armed, last_refused);

    // the job takes the last accepted set, then a refusal keeps ARMED low
    commit_case("final", base, 8'h00, 8'h00, pending, armed, last_refused);
    set_enable(1'b1);
    pulse(start_pulse(8'd9));
    expect_started("final job", 1, base, 0, 8'd9);
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    clear_irq(IRQ_CFG_TAKEN);
    armed = 1'b0;
    commit_case("refused after start", cfg_with_k(base, 0), ERR_K, ERR_K, pending, armed,
                last_refused);
    expect_cfg("active after refusal", base);
  endtask

  // a shadow write after a commit never reaches a job
  task automatic test_shadow();
    cfg_words_t base;
    cfg_words_t changed;
    base = good_cfg();
    changed = cfg_with_k(base, 0);

    write_shadow(base);
    commit();
    set_enable(1'b1);
    write_reg(ADDR_CFG0, changed.cfg0);
    read_expect(ADDR_CFG0, changed.cfg0);
    expect_cfg("pending after shadow write", base);
    pulse(start_pulse(8'd5));
    expect_started("first job", 1, base, 0, 8'd5);
    expect_cfg("active after start", base);
    read_expect(ADDR_JOB_INFO, 32'h0005_0100);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    read_expect(ADDR_STATUS, 32'h2, 32'h3);

    // more shadow writes between jobs
    write_reg(ADDR_CFG1, 32'h0);
    write_reg(ADDR_CFG2, 32'h0);
    pulse(start_pulse(8'd6));
    expect_started("second job", 2, base, 1, 8'd6);

    // committing the changed shadow is refused and the active set stays
    commit();
    read_expect(ADDR_COMMIT_ERR, {21'b0, ERR_K | ERR_SIZE_ZERO | (SOFT_OUTPUT ? ERR_LLR_CLIP : '0)
                });
    expect_cfg("active after refusal", base);
    pulse(start_pulse(8'd7));
    expect_started("third job", 3, base, 2, 8'd7);
  endtask

  // commits that meet a job start
  task automatic test_commit_meet();
    cfg_words_t set_a;
    cfg_words_t set_b;
    cfg_words_t set_c;
    cfg_words_t set_d;
    set_a = good_cfg();
    set_b = cfg_with_k(set_a, 2);
    set_c = cfg_with_k(set_a, KMAX);
    set_d = cfg_with_k(set_a, 1);
    set_d.cfg2[7:0] = 8'h33;

    // armed with A, B committed in the start cycle arms the following job
    write_shadow(set_a);
    commit();
    set_enable(1'b1);
    write_shadow(set_b);
    commit(start_pulse(8'd10));
    expect_started("armed start", 1, set_a, 0, 8'd10);
    read_expect(ADDR_STATUS, 32'h3, 32'h3);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    expect_cfg("pending after meet", set_b);
    clear_irq(IRQ_CFG_TAKEN);
    pulse(start_pulse(8'd11));
    expect_started("following job", 2, set_b, 1, 8'd11);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    clear_irq(IRQ_CFG_TAKEN);

    // not armed, the start reuses B and C arms the job after it
    write_shadow(set_c);
    commit(start_pulse(8'd12));
    expect_started("reuse start", 3, set_b, 2, 8'd12);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    read_expect(ADDR_STATUS, 32'h3, 32'h3);
    pulse(start_pulse(8'd13));
    expect_started("after reuse", 4, set_c, 3, 8'd13);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    clear_irq(IRQ_CFG_TAKEN);

    // a refused commit in the start cycle leaves the start alone
    write_shadow(set_d);
    commit();
    write_shadow(cfg_with_k(set_a, 0));
    commit(start_pulse(8'd14));
    expect_started("refused meet", 5, set_d, 4, 8'd14);
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN | IRQ_COMMIT_ERR));
    read_expect(ADDR_COMMIT_ERR, 32'(ERR_K));
    expect_cfg("active after refused meet", set_d);
    clear_irq(IRQ_CFG_TAKEN | IRQ_COMMIT_ERR);
    commit(start_pulse(8'd15));
    expect_started("refused meet unarmed", 6, set_d, 5, 8'd15);
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_COMMIT_ERR));
    read_expect(ADDR_JOB_INFO, 32'h000F_0105);
  endtask

  // ingest enable needs ENABLE and an accepted commit
  task automatic test_enable();
    cfg_words_t base;
    base = good_cfg();

    set_enable(1'b1);
    expect_value("ingest enable before commit", 64'(regs_ingest_enable), 64'(0));
    expect_value("rotation enable", 64'(regs_rot_enable), 64'(1));
    repeat (20) begin
      @(negedge clk);
      if (regs_ingest_enable !== 1'b0) fail("ingest enabled before a commit");
    end
    write_shadow(cfg_with_k(base, 0));
    commit();
    expect_value("ingest enable after refusal", 64'(regs_ingest_enable), 64'(0));
    read_expect(ADDR_STATUS, 32'h0, 32'h3);

    write_shadow(base);
    commit();
    expect_value("ingest enable after commit", 64'(regs_ingest_enable), 64'(1));
    read_expect(ADDR_STATUS, 32'h3, 32'h3);
    read_expect(ADDR_CTRL, 32'h1);

    set_enable(1'b0);
    expect_value("ingest enable with ENABLE 0", 64'(regs_ingest_enable), 64'(0));
    expect_value("rotation enable with ENABLE 0", 64'(regs_rot_enable), 64'(0));
    read_expect(ADDR_STATUS, 32'h3, 32'h3);

    // byte lane 0 carries ENABLE
    write_with(ADDR_CTRL, 32'hFFFF_FFFF, 4'b1110, '0);
    expect_value("ingest enable after masked write", 64'(regs_ingest_enable), 64'(0));
    read_expect(ADDR_CTRL, 32'h0);
    set_enable(1'b1);
    expect_value("ingest enable again", 64'(regs_ingest_enable), 64'(1));

    // CONFIGURED survives the job that takes the pending set
    pulse(start_pulse(8'd1));
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    expect_value("ingest enable after take", 64'(regs_ingest_enable), 64'(1));

    // reset clears ENABLE and CONFIGURED
    apply_reset(2);
    expect_value("ingest enable after reset", 64'(regs_ingest_enable), 64'(0));
    expect_value("rotation enable after reset", 64'(regs_rot_enable), 64'(0));
    set_enable(1'b1);
    expect_value("ingest enable after reset and ENABLE", 64'(regs_ingest_enable), 64'(0));
    write_shadow(base);
    commit();
    expect_value("ingest enable after second commit", 64'(regs_ingest_enable), 64'(1));
  endtask

  // jobs without a new commit reuse the active set
  task automatic test_reuse();
    cfg_words_t set_a;
    cfg_words_t set_b;
    pulses_t starts;
    set_a = good_cfg();
    set_b = cfg_with_k(set_a, 3);

    write_shadow(set_a);
    commit();
    set_enable(1'b1);
    pulse(start_pulse(8'd100));
    expect_started("first", 1, set_a, 0, 8'd100);
    clear_irq(IRQ_CFG_TAKEN);
    pulse(start_pulse(8'd101));
    pulse(start_pulse(8'd102));
    expect_started("reuse", 3, set_a, 2, 8'd102);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    read_expect(ADDR_JOB_INFO, 32'h0066_0102);
    write_shadow(set_b);
    commit();
    pulse(start_pulse(8'd103));
    expect_started("new set", 4, set_b, 3, 8'd103);
    pulse(start_pulse(8'd104));
    expect_started("new set reused", 5, set_b, 4, 8'd104);

    // job ids wrap modulo 256 with back-to-back starts
    @(negedge clk);
    for (int index = 0; index < 251; index++) begin
      starts = start_pulse(8'(105 + index));
      pulses <= starts;
      @(negedge clk);
    end
    pulses <= '0;
    expect_value("job id after 256 starts", 64'(regs_ingest_job_id), 64'(0));
    expect_started("last before wrap", 256, set_b, 255, 8'(105 + 250));
    pulse(start_pulse(8'd7));
    expect_started("wrapped", 257, set_b, 0, 8'd7);
    read_expect(ADDR_JOB_INFO, 32'h0007_0100);
  endtask

  // sticky status, masking and write-one-to-clear
  task automatic test_irq();
    logic [6:0] simple_bits[4];
    cfg_words_t base;
    base = good_cfg();
    simple_bits = '{IRQ_JOB_DONE, IRQ_CHAN_FRAME, IRQ_SAMP_FRAME, IRQ_JOB_SKIPPED};

    // each pulse sets its bit, irq follows the enable
    for (int index = 0; index < 4; index++) begin
      pulse(irq_source(simple_bits[index]));
      read_expect(ADDR_IRQ_STATUS, 32'(simple_bits[index]));
      expect_value("irq masked", 64'(irq), 64'(0));
      write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_BITS) & ~32'(simple_bits[index]));
      expect_value("irq other enables", 64'(irq), 64'(0));
      write_reg(ADDR_IRQ_ENABLE, 32'(simple_bits[index]));
      expect_value("irq enabled", 64'(irq), 64'(1));
      read_expect(ADDR_IRQ_ENABLE, 32'(simple_bits[index]));

      // a write of zero, or with byte lane 0 off, clears nothing
      write_reg(ADDR_IRQ_STATUS, 32'h0);
      write_with(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110, '0);
      read_expect(ADDR_IRQ_STATUS, 32'(simple_bits[index]));

      // a set in the clearing cycle wins
      write_with(ADDR_IRQ_STATUS, 32'(simple_bits[index]), 4'hF, irq_source(simple_bits[index]));
      read_expect(ADDR_IRQ_STATUS, 32'(simple_bits[index]));
      expect_value("irq after lost clear", 64'(irq), 64'(1));
      clear_irq(simple_bits[index]);
      read_expect(ADDR_IRQ_STATUS, 32'h0);
      expect_value("irq after clear", 64'(irq), 64'(0));
      write_reg(ADDR_IRQ_ENABLE, 32'h0);
    end

    // clearing one bit while another is set
    pulse(irq_source(IRQ_CHAN_FRAME));
    write_with(ADDR_IRQ_STATUS, 32'(IRQ_CHAN_FRAME), 4'h1, irq_source(IRQ_SAMP_FRAME));
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_SAMP_FRAME));
    clear_irq(IRQ_SAMP_FRAME);

    // COMMIT_ERR and CFG_TAKEN
    write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_COMMIT_ERR));
    commit();
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_COMMIT_ERR));
    expect_value("irq commit error", 64'(irq), 64'(1));
    clear_irq(IRQ_COMMIT_ERR);
    expect_value("irq commit error cleared", 64'(irq), 64'(0));
    write_shadow(base);
    commit();
    set_enable(1'b1);
    write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_CFG_TAKEN));
    expect_value("irq before take", 64'(irq), 64'(0));
    pulse(start_pulse(8'd1));
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    expect_value("irq cfg taken", 64'(irq), 64'(1));
    commit();
    write_with(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN), 4'h1, start_pulse(8'd2));
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    clear_irq(IRQ_CFG_TAKEN);
    pulse(start_pulse(8'd3));
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    expect_value("irq reuse", 64'(irq), 64'(0));

    // STATS_OVF from a ninth entry, after the two JOB_DONE entries are popped
    write_reg(ADDR_STAT_POP, 32'h0);
    write_reg(ADDR_STAT_POP, 32'h0);
    read_expect(ADDR_STATUS, 32'h0, 32'(STATUS_STATS_VALID));
    clear_irq(IRQ_BITS[6:0]);
    write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_STATS_OVF));
    for (int index = 0; index < 9; index++) begin
      pulse(push_pulse(8'(index), 24'(index), 24'(index)));
      expect_value("irq overflow", 64'(irq), 64'(index == 8));
    end
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_STATS_OVF | IRQ_JOB_DONE));
    write_with(ADDR_IRQ_STATUS, 32'(IRQ_STATS_OVF), 4'h1, push_pulse(8'd9, 24'd0, 24'd0));
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_STATS_OVF | IRQ_JOB_DONE));
    write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_BITS));
    expect_value("irq all enabled", 64'(irq), 64'(1));
    clear_irq(7'h7F);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    expect_value("irq all clear", 64'(irq), 64'(0));

    // several sources in one cycle
    begin
      pulses_t together;
      together = push_pulse(8'd1, 24'd1, 24'd1);
      together.chan_frame = 1'b1;
      together.samp_frame = 1'b1;
      together.job_skip = 1'b1;
      pulse(together);
      read_expect(
          ADDR_IRQ_STATUS,
          32'(IRQ_JOB_DONE | IRQ_CHAN_FRAME | IRQ_SAMP_FRAME | IRQ_JOB_SKIPPED | IRQ_STATS_OVF));
    end

    // IRQ_ENABLE honours byte lanes
    write_with(ADDR_IRQ_ENABLE, 32'h0, 4'b1110, '0);
    read_expect(ADDR_IRQ_ENABLE, 32'(IRQ_BITS));
    write_with(ADDR_IRQ_ENABLE, 32'hFFFF_FF00, 4'b0001, '0);
    read_expect(ADDR_IRQ_ENABLE, 32'h0);
    expect_value("irq none enabled", 64'(irq), 64'(0));
  endtask

  // statistics fifo
  task automatic pop_expect(logic [7:0] job_id, clip_count_t clip, logic [23:0] sat);
    read_expect(ADDR_STAT_JOB, {23'b0, 1'b1, job_id});
    read_expect(ADDR_STAT_CLIP, 32'(clip));
    read_expect(ADDR_STAT_SAT, {8'b0, sat});
    write_reg(ADDR_STAT_POP, 32'h0);
  endtask

  function automatic clip_count_t clip_of(int index);
    return clip_count_t'(32'h00A0_0000 + index * 3);
  endfunction

  function automatic logic [23:0] sat_of(int index);
    return (index == 3) ? 24'hFF_FFFF : 24'(index * 7);
  endfunction

  task automatic test_stats();
    cfg_words_t base;
    base = good_cfg();
    write_shadow(base);
    commit();
    set_enable(1'b1);

    // one-entry jobs end back to back under a held fifo
    @(negedge clk);
    for (int index = 0; index < 10; index++) begin
      pulses <= start_pulse(8'(index));
      @(negedge clk);
    end
    for (int index = 0; index < 9; index++) begin
      pulses <= push_pulse(8'(index), clip_of(index), sat_of(index));
      @(negedge clk);
    end
    pulses <= '0;
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN | IRQ_JOB_DONE | IRQ_STATS_OVF));
    read_expect(ADDR_STATUS, 32'(STATUS_STATS_VALID), 32'(STATUS_STATS_VALID));
    read_expect(ADDR_STAT_JOB, 32'h100);
    read_expect(ADDR_STAT_CLIP, 32'(clip_of(0)));
    read_expect(ADDR_STAT_SAT, {8'b0, sat_of(0)});
    clear_irq(IRQ_JOB_DONE | IRQ_STATS_OVF);

    // a push into the full fifo in the cycle of a pop is taken
    write_with(ADDR_STAT_POP, 32'h0, 4'h0, push_pulse(8'd9, clip_of(9), sat_of(9)));
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN | IRQ_JOB_DONE));
    pulse(push_pulse(8'd10, 24'd0, 24'd0));
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN | IRQ_JOB_DONE | IRQ_STATS_OVF));
    clear_irq(7'h7F);
    for (int index = 1; index < 8; index++) begin
      pop_expect(8'(index), clip_of(index), sat_of(index));
    end

    // push and pop together on a partly filled fifo keep the count
    pulse(push_pulse(8'd20, 24'd20, 24'd21));
    write_with(ADDR_STAT_POP, 32'hFFFF_FFFF, 4'hF, push_pulse(8'd21, 24'd22, 24'd23));
    pop_expect(8'd20, 24'd20, 24'd21);
    pop_expect(8'd21, 24'd22, 24'd23);
    read_expect(ADDR_STAT_JOB, 32'h0, 32'h100);
    read_expect(ADDR_STATUS, 32'h0, 32'(STATUS_STATS_VALID));

    // pops of an empty fifo do nothing, then one entry goes through
    write_reg(ADDR_STAT_POP, 32'h1);
    write_reg(ADDR_STAT_POP, 32'h1);
    read_expect(ADDR_STAT_JOB, 32'h0, 32'h100);
    read_expect(ADDR_STAT_POP, 32'h0);
    write_with(ADDR_STAT_POP, 32'h0, 4'h0, push_pulse(8'd30, 24'd31, 24'd32));
    pop_expect(8'd30, 24'd31, 24'd32);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_JOB_DONE));

    // fill again past full and drain completely
    for (int index = 0; index < 12; index++) begin
      pulse(push_pulse(8'(40 + index), clip_of(index), sat_of(index)));
    end
    for (int index = 0; index < 8; index++) begin
      pop_expect(8'(40 + index), clip_of(index), sat_of(index));
    end
    read_expect(ADDR_STATUS, 32'h0, 32'(STATUS_STATS_VALID));
  endtask

  // unmapped addresses, read-only registers and byte enables
  task automatic snapshot(output logic [31:0] values[NUM_MAPPED]);
    for (int index = 0; index < NUM_MAPPED; index++) begin
      read_reg(MAPPED[index], values[index]);
    end
  endtask

  task automatic test_apb();
    logic [11:0] unmapped[12];
    logic [31:0] values_before[NUM_MAPPED];
    logic [31:0] values_after[NUM_MAPPED];
    logic [31:0] data;
    logic error;
    int waits;
    unmapped = '{
        12'h058,
        12'h038,
        12'h03C,
        12'h050,
        12'h054,
        12'h080,
        12'h100,
        12'h400,
        12'hFFC,
        12'h001,
        12'h00A,
        12'h823
    };

    check_reset_values();

    // a known state to compare against
    write_shadow(good_cfg());
    write_reg(ADDR_IRQ_ENABLE, 32'h55);
    pulse(push_pulse(8'd3, 24'd4, 24'd5));
    set_enable(1'b1);
    snapshot(values_before);

    foreach (unmapped[index]) begin
      apb_transfer(1'b0, unmapped[index], '0, 4'h0, '0, data, error, waits);
      expect_value($sformatf("pslverr on read of %03h", unmapped[index]), 64'(error), 64'(1));
      expect_value($sformatf("read of %03h", unmapped[index]), 64'(data), 64'(0));
      apb_transfer(1'b1, unmapped[index], 32'hFFFF_FFFF, 4'hF, '0, data, error, waits);
      expect_value($sformatf("pslverr on write of %03h", unmapped[index]), 64'(error), 64'(1));
    end

    // read-only registers ignore writes without an error
    write_reg(ADDR_ID, 32'hFFFF_FFFF);
    write_reg(ADDR_BUILD, 32'h0);
    write_reg(ADDR_BUILD1, 32'hFFFF_FFFF);
    write_reg(ADDR_STATUS, 32'hFFFF_FFFF);
    write_reg(ADDR_COMMIT_ERR, 32'hFFFF_FFFF);
    write_reg(ADDR_JOB_INFO, 32'hFFFF_FFFF);
    write_reg(ADDR_STAT_JOB, 32'hFFFF_FFFF);
    write_reg(ADDR_STAT_CLIP, 32'hFFFF_FFFF);
    write_reg(ADDR_STAT_SAT, 32'hFFFF_FFFF);
    snapshot(values_after);
    for (int index = 0; index < NUM_MAPPED; index++) begin
      expect_value($sformatf("register %03h after stray writes", MAPPED[index]),
                   64'(values_after[index]), 64'(values_before[index]));
    end

    // byte enables on the shadow registers
    write_reg(ADDR_CFG0, 32'h0);
    write_reg(ADDR_CFG1, 32'h0);
    write_reg(ADDR_CFG2, 32'h0);
    write_with(ADDR_CFG0, 32'hFFFF_FFFF, 4'b0001, '0);
    read_expect(ADDR_CFG0, 32'h0000_00FF);
    write_with(ADDR_CFG0, 32'hFFFF_FFFF, 4'b0100, '0);
    read_expect(ADDR_CFG0, 32'h003F_00FF);
    write_with(ADDR_CFG0, 32'h1234_5600, 4'b1010, '0);
    read_expect(ADDR_CFG0, 32'h123F_56FF);
    write_with(ADDR_CFG0, 32'h0, 4'b0000, '0);
    read_expect(ADDR_CFG0, 32'h123F_56FF);
    write_with(ADDR_CFG1, 32'hFFFF_FFFF, 4'b0010, '0);
    read_expect(ADDR_CFG1, 32'h0000_0F00);
    write_with(ADDR_CFG1, 32'hFFFF_FFAB, 4'b0101, '0);
    read_expect(ADDR_CFG1, 32'h00FF_0FAB);
    write_with(ADDR_CFG2, 32'hFFFF_FFFF, 4'b0010, '0);
    read_expect(ADDR_CFG2, 32'h0000_7F00);
    write_with(ADDR_CFG2, 32'h0000_0042, 4'b1101, '0);
    read_expect(ADDR_CFG2, 32'h0000_7F42);
    write_reg(ADDR_CFG0, 32'hFFFF_FFFF);
    read_expect(ADDR_CFG0, CFG0_BITS);
    write_reg(ADDR_CFG1, 32'hFFFF_FFFF);
    read_expect(ADDR_CFG1, CFG1_BITS);
    write_reg(ADDR_CFG2, 32'hFFFF_FFFF);
    read_expect(ADDR_CFG2, CFG2_BITS);
    write_cfg3(32'hFFFF_FFFF);
    read_expect(ADDR_CFG3, CFG3_BITS);
    write_cfg3(32'h0);
    write_with(ADDR_CFG3, 32'hFFFF_FFFF, 4'b1110, '0);
    read_expect(ADDR_CFG3, 32'h0000_1F00);
    write_with(ADDR_CFG3, 32'h0000_0A05, 4'b0001, '0);
    read_expect(ADDR_CFG3, 32'h0000_1F05);
    write_with(ADDR_CFG3, 32'h0000_0A05, 4'b0010, '0);
    read_expect(ADDR_CFG3, 32'h0000_0A05);
    write_cfg3(32'h0);

    // CTRL reads COMMIT as zero, its other bytes are ignored
    write_with(ADDR_CTRL, 32'hFFFF_FFFC, 4'hF, '0);
    read_expect(ADDR_CTRL, 32'h0);
    write_with(ADDR_CTRL, 32'hFFFF_FF01, 4'hF, '0);
    read_expect(ADDR_CTRL, 32'h1);

    // a commit needs byte lane 0
    write_shadow(good_cfg());
    write_with(ADDR_CTRL, 32'h3, 4'b1110, '0);
    read_expect(ADDR_STATUS, 32'h0, 32'h3);
    write_with(ADDR_CTRL, 32'h3, 4'b0001, '0);
    read_expect(ADDR_STATUS, 32'h3, 32'h3);

    // bank states
    for (int state = 0; state < 16; state++) begin
      @(negedge clk);
      bank_state <= {bank_state_e'(state[3:2]), bank_state_e'(state[1:0])};
      read_expect(ADDR_STATUS, 32'(state << 2), 32'h3C);
    end
    bank_state <= {BANK_FREE, BANK_FREE};

    // back-to-back transfers without an idle cycle
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= ADDR_CFG2;
    pwdata <= 32'h0000_1111;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    @(negedge clk);
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= ADDR_CFG2;
    @(negedge clk);
    penable <= 1'b1;
    @(posedge clk);
    expect_value("back-to-back read", 64'(prdata), 64'(32'h0000_1111));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // reset between transfers and within a transfer
  task automatic reset_within_transfer(int mode, logic [11:0] address, logic [31:0] data);
    @(negedge clk);
    if (mode == 2) rst_n = 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= address;
    pwdata <= data;
    pstrb <= 4'hF;
    pulses <= '0;
    if (mode == 1) #2 rst_n = 1'b0;
    if (mode != 2) begin
      @(negedge clk);
      penable <= 1'b1;
    end
    if (mode == 0) #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    expect_value("pready in reset", 64'(pready), 64'(0));
    rst_n <= 1'b1;
    enable_bit   = 1'b0;
    cfg3_written = '0;
    cfg4_written = '0;
    started_jobs.delete();
    if (mode == 2) begin
      @(negedge clk);
      penable <= 1'b1;
    end
    @(posedge clk);
    expect_value("pready in the release cycle", 64'(pready), 64'(0));
    @(posedge clk);
    expect_value("pready after release", 64'(pready), 64'(1));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic test_reset();
    cfg_words_t base;
    base = good_cfg();

    // busy state, then reset between transfers
    write_shadow(base);
    commit();
    set_enable(1'b1);
    write_reg(ADDR_IRQ_ENABLE, 32'h7F);
    pulse(start_pulse(8'd3));
    commit();
    pulse(push_pulse(8'd0, 24'd1, 24'd2));
    pulse(irq_source(IRQ_CHAN_FRAME));
    write_shadow(cfg_with_k(base, 0));
    commit();
    expect_value("irq before reset", 64'(irq), 64'(1));
    apply_reset(4);
    check_reset_values();

    // reset in the access phase of a write, which completes after the release
    write_shadow(base);
    reset_within_transfer(0, ADDR_CFG2, 32'h0000_2233);
    read_expect(ADDR_CFG2, 32'h0000_2233);
    read_expect(ADDR_CFG0, 32'h0);
    read_expect(ADDR_CFG1, 32'h0);

    // reset in the setup phase
    write_shadow(base);
    reset_within_transfer(1, ADDR_IRQ_ENABLE, 32'h0000_0011);
    read_expect(ADDR_IRQ_ENABLE, 32'h11);
    read_expect(ADDR_CFG0, 32'h0);

    // the access phase falls in the release cycle
    write_shadow(base);
    reset_within_transfer(2, ADDR_CFG1, 32'h0007_0123);
    read_expect(ADDR_CFG1, 32'h0007_0123);
    read_expect(ADDR_CFG0, 32'h0);
    read_expect(ADDR_IRQ_ENABLE, 32'h0);

    // a read in the first cycle after reset waits one cycle
    @(negedge clk);
    rst_n = 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= ADDR_ID;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    penable <= 1'b1;
    @(posedge clk);
    expect_value("pready on the release cycle read", 64'(pready), 64'(0));
    @(posedge clk);
    expect_value("pready on the read after release", 64'(pready), 64'(1));
    expect_value("ID after release", 64'(prdata), 64'(ID_VALUE));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    check_reset_values();

    // random traffic with resets at random points
    run_random(6000, 6);
    apply_reset(2);
    check_reset_values();
  endtask

  // CFG3, BUILD1 and the reasons of bits 8 and 9
  task automatic expect_codes(string what, logic [11:0] codes, logic [3:0] noise_exp);
    @(negedge clk);
    for (int layer = 0; layer < 4; layer++) begin
      expect_value($sformatf("%s modulation %0d", what, layer),
                   64'(regs_ingest_cfg.modulation[layer]), 64'(codes[3*layer+:3]));
    end
    expect_value({what, " noise_exp"}, 64'(regs_ingest_cfg.noise_exp), 64'(noise_exp));
  endtask

  task automatic test_q1024();
    cfg_words_t base;
    cfg_words_t words;
    cfg_words_t pending;
    logic armed;
    reasons_t last_refused;
    reasons_t q1024_refused;
    reasons_t noise_refused;
    logic [11:0] base_codes;

    base = good_cfg();
    pending = '0;
    armed = 1'b0;
    last_refused = '0;
    q1024_refused = QAM1024 ? '0 : ERR_Q1024;
    noise_refused = QAM1024 ? '0 : ERR_NOISE_EXP;
    base_codes = QAM256 ? 12'b011_010_001_000 : 12'b010_010_001_000;

    read_expect(ADDR_BUILD1, build1_word(QAM1024, LAYERS_MAX, PRIOR_INPUT));
    read_expect(ADDR_CFG3, 32'h0);

    // an armed set first, so that a refusal is seen to keep it
    commit_case("base", base, '0, '0, pending, armed, last_refused);
    expect_codes("base", base_codes, 4'd0);

    // 1024-QAM on used layers
    words = base;
    words.cfg3 = make_cfg3(4'b0001, 0);
    commit_case("1024-qam layer 0", words, q1024_refused, ERR_Q1024, pending, armed, last_refused);
    read_expect(ADDR_CFG3, 32'h0000_0001);
    if (QAM1024) expect_codes("1024-qam layer 0", {base_codes[11:3], 3'd4}, 4'd0);
    else expect_codes("kept after 1024-qam layer 0", base_codes, 4'd0);
    words.cfg3 = make_cfg3(4'b1111, 0);
    commit_case("1024-qam every layer", words, q1024_refused, ERR_Q1024, pending, armed,
                last_refused);
    if (QAM1024) expect_codes("1024-qam every layer", 12'b100_100_100_100, 4'd0);
    words.cfg0 = make_cfg0(2, 4, 8'b11_11_11_11, 4, 4, 1);
    words.cfg3 = make_cfg3(4'b0010, 0);
    commit_case("1024-qam layer 1 of 2", words, q1024_refused, ERR_Q1024 | ERR_QAM256, pending,
                armed, last_refused);
    if (QAM1024) expect_codes("1024-qam layer 1 of 2", 12'b011_011_100_011, 4'd0);

    // Q1024 of an unused layer is not a reason, nor does it reach the configuration
    words = base;
    words.cfg0[2:0] = 3'd2;
    words.cfg3 = make_cfg3(4'b1100, 0);
    commit_case("1024-qam unused layers", words, '0, '0, pending, armed, last_refused);
    if (QAM1024) expect_codes("1024-qam unused layers", {6'b100_100, base_codes[5:0]}, 4'd0);
    else expect_codes("1024-qam unused layers", base_codes, 4'd0);

    // NOISE_EXP
    words = base;
    words.cfg3 = make_cfg3(4'b0000, 1);
    commit_case("noise exp 1", words, noise_refused, ERR_NOISE_EXP, pending, armed, last_refused);
    if (QAM1024) expect_codes("noise exp 1", base_codes, 4'd1);
    words.cfg3 = make_cfg3(4'b0000, 15);
    commit_case("noise exp 15", words, noise_refused, ERR_NOISE_EXP, pending, armed, last_refused);
    if (QAM1024) expect_codes("noise exp 15", base_codes, 4'd15);
    words.cfg0[2:0] = 3'd2;
    words.cfg3 = make_cfg3(4'b1000, 3);
    commit_case("noise exp with an unused 1024-qam layer", words, noise_refused, ERR_NOISE_EXP,
                pending, armed, last_refused);

    // with other reasons
    words = cfg_with_k(base, 0);
    words.cfg3 = make_cfg3(4'b0100, 9);
    commit_case("k 0, 1024-qam and noise exp", words, ERR_K | q1024_refused | noise_refused,
                ERR_K | ERR_Q1024 | ERR_NOISE_EXP, pending, armed, last_refused);
    words = base;
    words.cfg0[9:8] = 2'd3;
    words.cfg3 = make_cfg3(4'b0001, 0);
    commit_case("1024-qam over 256-qam", words, q1024_refused, ERR_Q1024 | ERR_QAM256, pending,
                armed, last_refused);
    if (QAM1024) expect_codes("1024-qam over 256-qam", {base_codes[11:3], 3'd4}, 4'd0);

    // a job takes the last accepted set
    words = base;
    words.cfg3 = make_cfg3(4'b0100, 9);
    commit_case("final", words, q1024_refused | noise_refused, ERR_Q1024 | ERR_NOISE_EXP, pending,
                armed, last_refused);
    set_enable(1'b1);
    pulse(start_pulse(8'd40));
    expect_started("final job", 1, pending, 0, 8'd40);
    if (QAM1024) expect_codes("final job", {base_codes[11:9], 3'd4, base_codes[5:0]}, 4'd9);
    else expect_codes("final job", base_codes, 4'd0);
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN), 32'(IRQ_CFG_TAKEN));
    clear_irq(IRQ_CFG_TAKEN);
    armed = 1'b0;

    // a refusal without an armed set leaves the active set
    words.cfg3 = make_cfg3(4'b0011, 2);
    commit_case("refused after start", words, q1024_refused | noise_refused,
                ERR_Q1024 | ERR_NOISE_EXP, pending, armed, last_refused);
    if (!QAM1024) begin
      expect_cfg("active after refusal", pending);
      pulse(start_pulse(8'd41));
      expect_started("job after refusal", 2, pending, 1, 8'd41);
    end
    read_expect(ADDR_COMMIT_ERR, {21'b0, last_refused});
  endtask

  // layer counts 5 to 8, CFG4 and the bits the 8-layer option adds
  function automatic logic [2:0] layer_code(cfg_words_t words, int layer);
    if (layer >= LAYERS_MAX) return 3'd0;
    if (QAM1024 && words.cfg3[layer]) return CODE_QAM1024;
    return {1'b0, mod_field(words, layer)};
  endfunction

  task automatic expect_layers(string what, cfg_words_t words);
    @(negedge clk);
    expect_value({what, " layers"}, 64'(regs_ingest_cfg.layers), 64'(words.cfg0[3:0]));
    for (int layer = 0; layer < 8; layer++) begin
      expect_value($sformatf("%s modulation %0d", what, layer),
                   64'(regs_ingest_cfg.modulation[layer]), 64'(layer_code(words, layer)));
    end
  endtask

  task automatic test_layers();
    localparam bit WIDE = (LAYERS_MAX == 8);
    cfg_words_t base;
    cfg_words_t words;
    cfg_words_t pending;
    logic armed;
    reasons_t last_refused;
    reasons_t expected;
    reasons_t dimensions;
    reasons_t q1024_refused;
    reasons_t qam256_refused;

    pending = '0;
    armed = 1'b0;
    last_refused = '0;
    dimensions = WIDE ? '0 : ERR_DIMENSIONS;
    q1024_refused = QAM1024 ? '0 : ERR_Q1024;
    qam256_refused = QAM256 ? '0 : ERR_QAM256;

    // the new bits are stored and read back in every build
    read_expect(ADDR_BUILD1, {29'b0, PRIOR_INPUT, WIDE, QAM1024});
    read_expect(ADDR_CFG4, 32'h0);
    write_cfg4(32'hFFFF_FFFF);
    read_expect(ADDR_CFG4, 32'h0000_00FF);
    write_with(ADDR_CFG4, 32'h0, 4'b1110, '0);
    read_expect(ADDR_CFG4, 32'h0000_00FF);
    write_with(ADDR_CFG4, 32'hFFFF_FF5A, 4'b0001, '0);
    read_expect(ADDR_CFG4, 32'h0000_005A);
    write_cfg4(32'h0);
    read_expect(ADDR_CFG4, 32'h0);
    write_reg(ADDR_CFG0, 32'h0000_000F);
    read_expect(ADDR_CFG0, 32'h0000_000F);
    write_cfg3(32'h0000_00F0);
    read_expect(ADDR_CFG3, 32'h0000_00F0);
    write_cfg3(32'h0);

    // MOD4 is 256-QAM only where the build has it, so the base set passes every build
    base = good_cfg();
    base.cfg4 = make_cfg4(QAM256 ? 8'b00_01_10_11 : 8'b00_01_10_10);
    commit_expect("base", base, '0, pending, armed, last_refused);
    expect_layers("base", base);

    // every layer count over 8 antennas
    for (int layers = 1; layers < 16; layers++) begin
      words = base;
      words.cfg0[3:0] = 4'(layers);
      expected = '0;
      if (layers > LAYERS_MAX) expected |= ERR_DIMENSIONS;
      if (layers > 8) expected |= ERR_LAYERS_ANTENNAS;
      commit_expect($sformatf("%0d layers", layers), words, expected, pending, armed,
                    last_refused);
      expect_layers($sformatf("after %0d layers", layers), pending);
    end

    // layers against antennas
    words = base;
    words.cfg0 = make_cfg0(5, 5, base.cfg0[15:8], 4, 4, 0);
    commit_expect("5 layers over 5 antennas", words, dimensions, pending, armed, last_refused);
    words.cfg0 = make_cfg0(6, 5, base.cfg0[15:8], 4, 4, 0);
    commit_expect("6 layers over 5 antennas", words, dimensions | ERR_LAYERS_ANTENNAS, pending,
                  armed, last_refused);
    words.cfg0 = make_cfg0(8, 0, base.cfg0[15:8], 4, 4, 0);
    commit_expect("8 layers over no antenna", words, ERR_DIMENSIONS | ERR_LAYERS_ANTENNAS,
                  pending, armed, last_refused);

    // 256-QAM on layers 4 to 7, checked on used layers only
    words = base;
    words.cfg0[3:0] = 4'd4;
    words.cfg4 = make_cfg4(8'hFF);
    commit_expect("256-qam on unused layers 4 to 7", words, '0, pending, armed, last_refused);
    expect_layers("256-qam on unused layers 4 to 7", pending);
    words.cfg0[3:0] = 4'd5;
    words.cfg4 = make_cfg4(8'b11_11_11_10);
    commit_expect("256-qam on unused layers 5 to 7", words, dimensions, pending, armed,
                  last_refused);
    words.cfg0[3:0] = 4'd6;
    commit_expect("256-qam on layer 5", words, dimensions | qam256_refused, pending, armed,
                  last_refused);
    words.cfg0[3:0] = 4'd8;
    words.cfg4 = make_cfg4(8'b11_00_00_00);
    commit_expect("256-qam on layer 7", words, dimensions | qam256_refused, pending, armed,
                  last_refused);

    // 1024-QAM on layers 4 to 7
    words = base;
    words.cfg0[3:0] = 4'd4;
    words.cfg3 = make_cfg3(8'hF0, 0);
    commit_expect("1024-qam on unused layers 4 to 7", words, '0, pending, armed, last_refused);
    expect_layers("1024-qam on unused layers 4 to 7", pending);
    words.cfg0[3:0] = 4'd6;
    words.cfg3 = make_cfg3(8'hC0, 0);
    commit_expect("1024-qam on unused layers 6 and 7", words, dimensions, pending, armed,
                  last_refused);
    expect_layers("1024-qam on unused layers 6 and 7", pending);
    words.cfg0[3:0] = 4'd7;
    commit_expect("1024-qam on layer 6", words, dimensions | q1024_refused, pending, armed,
                  last_refused);
    words.cfg0[3:0] = 4'd8;
    words.cfg3 = make_cfg3(8'hF0, 0);
    commit_expect("1024-qam on layers 4 to 7", words, dimensions | q1024_refused, pending, armed,
                  last_refused);
    expect_layers("1024-qam on layers 4 to 7", pending);
    words.cfg3 = make_cfg3(8'hA5, 0);
    words.cfg4 = make_cfg4(8'hFF);
    commit_expect("1024-qam over 256-qam, 8 layers", words,
                  dimensions | q1024_refused | (QAM1024 ? '0 : qam256_refused), pending, armed,
                  last_refused);
    expect_layers("1024-qam over 256-qam, 8 layers", pending);

    // the widest set the build takes goes to a job
    words = base;
    words.cfg0[3:0] = 4'(LAYERS_MAX);
    words.cfg3 = make_cfg3(QAM1024 ? 8'h90 : 8'h00, 0);
    words.cfg4 = make_cfg4(QAM256 ? 8'b11_10_01_00 : 8'b10_10_01_00);
    commit_expect("widest", words, '0, pending, armed, last_refused);
    set_enable(1'b1);
    pulse(start_pulse(8'd60));
    expect_started("widest job", 1, words, 0, 8'd60);
    expect_layers("widest job", words);
    read_expect(ADDR_STATUS, 32'h2, 32'h3);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CFG_TAKEN));
    clear_irq(IRQ_CFG_TAKEN);
    armed = 1'b0;

    // a refusal keeps the active set
    words.cfg0[3:0] = 4'(LAYERS_MAX + 1);
    commit_expect("one layer past the build", words,
                  ERR_DIMENSIONS | (WIDE ? ERR_LAYERS_ANTENNAS : '0), pending, armed, last_refused);
    expect_layers("active after refusal", pending);

    // STAT_CLIP keeps 27 bits in the 8-layer build and 24 in the default build
    if (WIDE) begin
      pulse(push_pulse(8'd1, 27'h100_0000, 24'd3));
      pulse(push_pulse(8'd2, 27'h7FF_FFFF, 24'hFF_FFFF));
      pulse(push_pulse(8'd3, 27'h555_5555, 24'd0));
      pop_expect(8'd1, 27'h100_0000, 24'd3);
      pop_expect(8'd2, 27'h7FF_FFFF, 24'hFF_FFFF);
      pop_expect(8'd3, 27'h555_5555, 24'd0);
    end else begin
      pulse(push_pulse(8'd1, 27'h0FF_FFFF, 24'd3));
      pop_expect(8'd1, 27'h0FF_FFFF, 24'd3);
    end
    read_expect(ADDR_STAT_JOB, 32'h0, 32'h100);
  endtask

  // a release 1.0 sequence writes CFG0 to CFG2 only
  function automatic cfg_t release_cfg(cfg_words_t words);
    cfg_t cfg;
    cfg = '0;
    cfg.layers = words.cfg0[2:0];
    cfg.antennas = words.cfg0[7:4];
    cfg.modulation[0] = mod_e'({1'b0, words.cfg0[9:8]});
    cfg.modulation[1] = mod_e'({1'b0, words.cfg0[11:10]});
    cfg.modulation[2] = mod_e'({1'b0, words.cfg0[13:12]});
    cfg.modulation[3] = mod_e'({1'b0, words.cfg0[15:14]});
    cfg.k = words.cfg0[21:16];
    cfg.group_size = words.cfg0[27:24];
    cfg.bit_order = words.cfg0[28];
    cfg.subcarriers = words.cfg1[11:0];
    cfg.symbols = words.cfg1[23:16];
    cfg.llr_scale = words.cfg2[7:0];
    cfg.llr_clip = words.cfg2[14:8];
    if (PRIOR_INPUT) begin
      cfg.prior_rm = prior_scale_ref(int'(words.cfg2[7:0])).rm;
      cfg.prior_rf = prior_scale_ref(int'(words.cfg2[7:0])).rf;
    end
    return cfg;
  endfunction

  task automatic test_release();
    cfg_words_t words;
    cfg_words_t accepted;
    logic refused;
    int jobs;
    int refusals;

    words = good_cfg();
    write_reg(ADDR_CFG0, words.cfg0);
    write_reg(ADDR_CFG1, words.cfg1);
    write_reg(ADDR_CFG2, words.cfg2);
    commit();
    accepted = words;
    set_enable(1'b1);
    jobs = 0;
    refusals = 0;

    // every MODn combination at every layer count
    for (int layers = 1; layers <= 4; layers++) begin
      for (int code = 0; code < 256; code++) begin
        words.cfg0 =
            make_cfg0(layers, 8 - code % 4, 8'(code), 1 + code % KMAX, 4 + code % 9, code % 2);
        refused = 1'b0;
        for (int layer = 0; layer < layers; layer++) begin
          if (!QAM256 && words.cfg0[8+2*layer+:2] == 2'd3) refused = 1'b1;
        end
        write_reg(ADDR_CFG0, words.cfg0);
        commit();
        if (refused) begin
          refusals++;
          read_expect(ADDR_COMMIT_ERR, 32'(ERR_QAM256));
        end else begin
          accepted = words;
        end
        @(negedge clk);
        if (regs_ingest_cfg !== release_cfg(accepted)) begin
          fail($sformatf(
               "layers %0d modulation %02h: offered %0h, expected %0h",
               layers,
               code,
               regs_ingest_cfg,
               release_cfg(
                   accepted
               )
               ));
        end
        if (code % 8 == 7) begin
          pulse(start_pulse(8'(jobs)));
          jobs++;
          if (started_jobs[$].cfg !== release_cfg(accepted)) begin
            fail($sformatf(
                 "layers %0d modulation %02h: job took %0h, expected %0h",
                 layers,
                 code,
                 started_jobs[$].cfg,
                 release_cfg(
                     accepted
                 )
                 ));
          end
          @(negedge clk);
          if (regs_ingest_cfg !== release_cfg(accepted)) fail("active set after a job start");
        end
      end
    end
    read_expect(ADDR_CFG3, 32'h0);
    $display("%0d jobs, %0d refused commits", jobs, refusals);
    if (jobs != 128) fail("not every job started");
    // 64, 112, 148 and 175 of the 256 codes put 256-QAM on a used layer
    if (refusals != (QAM256 ? 0 : 499)) fail($sformatf("%0d refusals", refusals));
  endtask

  // PRIOR_EN, the scale table, PRIOR_FRAME and BUILD1 bit 2
  task automatic expect_prior(string what, logic prior_en, int scale);
    prior_scale_t expected;
    expected = PRIOR_INPUT ? prior_scale_ref(scale) : '0;
    @(negedge clk);
    expect_value({what, " prior_en"}, 64'(regs_ingest_cfg.prior_en), 64'(prior_en));
    expect_value({what, " prior_rm"}, 64'(regs_ingest_cfg.prior_rm), 64'(expected.rm));
    expect_value({what, " prior_rf"}, 64'(regs_ingest_cfg.prior_rf), 64'(expected.rf));
  endtask

  task automatic check_scale_ref(int scale, int rm, int rf);
    prior_scale_t value;
    value = prior_scale_ref(scale);
    expect_value($sformatf("reference rm of %0d", scale), 64'(value.rm), 64'(rm));
    expect_value($sformatf("reference f of %0d", scale), 64'(value.rf), 64'(rf));
  endtask

  task automatic test_prior();
    cfg_words_t base;
    cfg_words_t words;
    cfg_words_t pending;
    logic armed;
    reasons_t last_refused;
    reasons_t prior_refused;
    reasons_t expected;
    pulses_t prior_pulse;
    pulses_t together;
    int clip;
    int accepted;

    base = good_cfg();
    pending = '0;
    armed = 1'b0;
    last_refused = '0;
    prior_refused = PRIOR_INPUT ? '0 : ERR_PRIOR;
    clip = (CLIP_MAX > 63) ? 63 : CLIP_MAX;
    accepted = 0;

    // reference values worked out by hand
    check_scale_ref(0, 0, 0);
    check_scale_ref(1, 256, 1);
    check_scale_ref(3, 171, 2);
    check_scale_ref(5, 205, 3);
    check_scale_ref(7, 146, 3);
    check_scale_ref(16, 256, 5);
    check_scale_ref(127, 129, 7);
    check_scale_ref(128, 256, 8);
    check_scale_ref(129, 254, 8);
    check_scale_ref(255, 129, 8);

    // BUILD1 and CFG3 bit 12 in every build
    read_expect(ADDR_BUILD1, build1_word(QAM1024, LAYERS_MAX, PRIOR_INPUT));
    read_expect(ADDR_CFG3, 32'h0);
    write_cfg3(make_cfg3(8'h00, 0, 1'b1));
    read_expect(ADDR_CFG3, 32'h0000_1000);
    write_with(ADDR_CFG3, 32'h0, 4'b1101, '0);
    read_expect(ADDR_CFG3, 32'h0000_1000);
    write_with(ADDR_CFG3, 32'hFFFF_EFFF, 4'b0010, '0);
    read_expect(ADDR_CFG3, 32'h0000_0F00);
    write_with(ADDR_CFG3, 32'hFFFF_FFFF, 4'b0010, '0);
    read_expect(ADDR_CFG3, 32'h0000_1F00);
    write_cfg3(32'h0);

    // refusals and the pending set
    commit_expect("base", base, '0, pending, armed, last_refused);
    expect_prior("base", 1'b0, 16);
    words = base;
    words.cfg3 = make_cfg3(8'h00, 0, 1'b1);
    commit_expect("prior", words, prior_refused, pending, armed, last_refused);
    expect_prior("after prior", PRIOR_INPUT, 16);
    words.cfg2 = make_cfg2(0, clip);
    commit_expect("prior with scale 0", words, ERR_PRIOR, pending, armed, last_refused);
    expect_prior("after prior with scale 0", PRIOR_INPUT, 16);
    words.cfg3 = '0;
    commit_expect("scale 0 without prior", words, '0, pending, armed, last_refused);
    expect_prior("scale 0 without prior", 1'b0, 0);
    words = cfg_with_k(base, 0);
    words.cfg2 = make_cfg2(0, clip);
    words.cfg3 = make_cfg3(8'h00, 0, 1'b1);
    commit_expect("k 0 and prior with scale 0", words, ERR_K | ERR_PRIOR, pending, armed,
                  last_refused);
    words = base;
    words.cfg3 = make_cfg3(8'h01, 2, 1'b1);
    expected = prior_refused | (QAM1024 ? '0 : (ERR_Q1024 | ERR_NOISE_EXP));
    commit_expect("prior, 1024-qam and noise exp", words, expected, pending, armed, last_refused);
    if (expected == '0) expect_prior("prior, 1024-qam and noise exp", 1'b1, 16);
    words.cfg2 = make_cfg2(0, 0);
    expected = ERR_PRIOR | (QAM1024 ? '0 : (ERR_Q1024 | ERR_NOISE_EXP))
        | (SOFT_OUTPUT ? ERR_LLR_CLIP : '0);
    commit_expect("prior, scale 0 and clip 0", words, expected, pending, armed, last_refused);

    // the table for every LLR_SCALE, with and without PRIOR_EN
    for (int scale = 0; scale < 256; scale++) begin
      words = base;
      words.cfg2 = make_cfg2(scale, clip);
      words.cfg3 = make_cfg3(8'h00, 0, 1'b1);
      expected = (PRIOR_INPUT && scale != 0) ? '0 : ERR_PRIOR;
      commit_expect($sformatf("prior at scale %0d", scale), words, expected, pending, armed,
                    last_refused);
      if (expected == '0) begin
        expect_prior($sformatf("prior at scale %0d", scale), 1'b1, scale);
        accepted++;
      end
      words.cfg3 = '0;
      commit_expect($sformatf("scale %0d", scale), words, '0, pending, armed, last_refused);
      expect_prior($sformatf("scale %0d", scale), 1'b0, scale);
    end
    expect_value("accepted commits with PRIOR_EN", 64'(accepted), 64'(PRIOR_INPUT ? 255 : 0));

    // a job takes the set, and a refusal keeps it
    words = base;
    words.cfg2 = make_cfg2(200, clip);
    words.cfg3 = make_cfg3(8'h00, 0, 1'b1);
    commit_expect("final", words, prior_refused, pending, armed, last_refused);
    set_enable(1'b1);
    pulse(start_pulse(8'd70));
    expect_started("final job", 1, pending, 0, 8'd70);
    expect_prior("final job", PRIOR_INPUT, PRIOR_INPUT ? 200 : 16);
    clear_irq(IRQ_CFG_TAKEN);
    armed = 1'b0;
    words.cfg2 = make_cfg2(0, clip);
    commit_expect("refused after start", words, ERR_PRIOR, pending, armed, last_refused);
    pulse(start_pulse(8'd71));
    expect_started("job after refusal", 2, pending, 1, 8'd71);

    // a job that starts in the cycle after a commit takes the new scale
    words = base;
    words.cfg2 = make_cfg2(100, clip);
    words.cfg3 = make_cfg3(8'h00, 0, 1'b1);
    write_shadow(words);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= ADDR_CTRL;
    pwdata <= {30'b0, 1'b1, enable_bit};
    pstrb <= 4'h1;
    @(negedge clk);
    penable <= 1'b1;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pulses <= start_pulse(8'd72);
    @(negedge clk);
    pulses <= '0;
    if (prior_refused == '0) pending = words;
    expect_started("job in the cycle after a commit", 3, pending, 2, 8'd72);
    expect_prior("job in the cycle after a commit", PRIOR_INPUT, PRIOR_INPUT ? 100 : 16);
    read_expect(ADDR_STATUS, 32'h2, 32'h3);

    // PRIOR_FRAME sets only in a build with the option, its enable is stored in every build
    prior_pulse = '0;
    prior_pulse.prior_err = 1'b1;
    clear_irq(8'hFF);
    pulse(prior_pulse);
    read_expect(ADDR_IRQ_STATUS, PRIOR_INPUT ? 32'(IRQ_PRIOR_FRAME) : 32'h0);
    expect_value("irq with PRIOR_FRAME masked", 64'(irq), 64'(0));
    write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_PRIOR_FRAME));
    read_expect(ADDR_IRQ_ENABLE, 32'(IRQ_PRIOR_FRAME));
    expect_value("irq with PRIOR_FRAME enabled", 64'(irq), 64'(PRIOR_INPUT));
    write_reg(ADDR_IRQ_ENABLE, 32'h7F);
    expect_value("irq with the other enables", 64'(irq), 64'(0));
    write_reg(ADDR_IRQ_ENABLE, 32'(IRQ_PRIOR_FRAME));

    // a clear needs byte lane 0, and a set in the clearing cycle wins
    write_with(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110, '0);
    read_expect(ADDR_IRQ_STATUS, PRIOR_INPUT ? 32'(IRQ_PRIOR_FRAME) : 32'h0);
    write_with(ADDR_IRQ_STATUS, 32'(IRQ_PRIOR_FRAME), 4'hF, prior_pulse);
    read_expect(ADDR_IRQ_STATUS, PRIOR_INPUT ? 32'(IRQ_PRIOR_FRAME) : 32'h0);
    expect_value("irq after lost clear", 64'(irq), 64'(PRIOR_INPUT));
    clear_irq(IRQ_PRIOR_FRAME);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    expect_value("irq after clear", 64'(irq), 64'(0));

    // with other sources in one cycle, then cleared on its own
    together = prior_pulse;
    together.chan_frame = 1'b1;
    together.samp_frame = 1'b1;
    pulse(together);
    read_expect(ADDR_IRQ_STATUS,
                32'(IRQ_CHAN_FRAME | IRQ_SAMP_FRAME) | (PRIOR_INPUT ? 32'(IRQ_PRIOR_FRAME) : 32'h0));
    clear_irq(IRQ_PRIOR_FRAME);
    read_expect(ADDR_IRQ_STATUS, 32'(IRQ_CHAN_FRAME | IRQ_SAMP_FRAME));
    expect_value("irq with PRIOR_FRAME cleared", 64'(irq), 64'(0));
    pulse(prior_pulse);
    clear_irq(IRQ_CHAN_FRAME | IRQ_SAMP_FRAME);
    read_expect(ADDR_IRQ_STATUS, PRIOR_INPUT ? 32'(IRQ_PRIOR_FRAME) : 32'h0);

    // reset clears the bit and its enable
    apply_reset(2);
    read_expect(ADDR_IRQ_STATUS, 32'h0);
    read_expect(ADDR_IRQ_ENABLE, 32'h0);
    read_expect(ADDR_CFG3, 32'h0);
    expect_value("irq after reset", 64'(irq), 64'(0));
  endtask

  // random traffic against the model
  function automatic logic [31:0] random_cfg0();
    int layers;
    if ($urandom_range(3, 0) == 0) return $urandom();
    layers = $urandom_range(LAYERS_MAX, 1);
    return make_cfg0(
        layers,
        $urandom_range(
            8, layers
        ),
        8'($urandom()),
        $urandom_range(
            KMAX, 1
        ),
        $urandom_range(
            12, 1
        ),
        $urandom_range(
            1, 0)
    );
  endfunction

  function automatic logic [31:0] random_cfg1();
    int subcarriers;
    if ($urandom_range(3, 0) == 0) return $urandom();
    subcarriers = $urandom_range(GROUPS_PER_BANK > 4095 ? 4095 : GROUPS_PER_BANK, 1);
    return make_cfg1(subcarriers, $urandom_range(255, 1));
  endfunction

  function automatic logic [31:0] random_cfg2();
    if ($urandom_range(3, 0) == 0) return $urandom();
    return make_cfg2($urandom(), $urandom_range(CLIP_MAX, 1));
  endfunction

  // mostly zero without QAM1024, where any other value blocks commits until the next write
  function automatic logic [31:0] random_cfg3();
    int pick;
    pick = $urandom_range(7, 0);
    if (pick == 0) return $urandom();
    if (pick == 1) return make_cfg3(8'($urandom()), $urandom_range(15, 0));
    if (pick == 2) return make_cfg3(8'($urandom()), 0);
    if (PRIOR_INPUT) begin
      return QAM1024 ? make_cfg3(8'($urandom()), $urandom_range(15, 0), 1'($urandom())) :
          make_cfg3(8'h0, 0, 1'($urandom()));
    end
    return QAM1024 ? make_cfg3(8'($urandom()), $urandom_range(15, 0)) : 32'h0;
  endfunction

  // without QAM256 mostly codes the build takes, so that 8-layer commits still pass
  function automatic logic [31:0] random_cfg4();
    logic [7:0] codes;
    if ($urandom_range(3, 0) == 0) return $urandom();
    codes = 8'($urandom());
    if (!QAM256) begin
      for (int layer = 0; layer < 4; layer++) codes[2*layer+:2] = 2'($urandom_range(2, 0));
    end
    return make_cfg4(codes);
  endfunction

  task automatic run_random(int cycles, int resets);
    typedef enum int {
      BUS_IDLE,
      BUS_SETUP,
      BUS_ACCESS
    } bus_state_e;
    bus_state_e bus_state;
    logic done;
    logic released;
    logic previous_rst_n;
    int reset_hold;
    int reset_gap;
    int resets_done;
    logic [7:0] slot;
    logic [7:0] open_jobs[$];
    pulses_t next_pulses;
    logic [11:0] address;

    bus_state = BUS_IDLE;
    previous_rst_n = rst_n;
    reset_hold = 0;
    resets_done = 0;
    reset_gap = (resets > 0) ? cycles / (resets + 1) : 0;
    slot = 8'($urandom());

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      done = psel && penable && pready;
      if (reset_hold > 0) begin
        reset_hold--;
        if (reset_hold == 0) rst_n <= 1'b1;
      end else if (reset_gap > 0 && cycle % reset_gap == reset_gap - 1) begin
        if ($urandom_range(1, 0) == 1) begin
          #($urandom_range(4, 1));
          rst_n = 1'b0;
          resets_done++;
          open_jobs.delete();
          reset_hold = $urandom_range(3, 1);
        end
      end
      @(negedge clk);

      // no pulses in reset or in the release cycle
      released = rst_n && previous_rst_n;
      previous_rst_n = rst_n;
      next_pulses = '0;
      if (released) begin
        if (regs_ingest_enable && $urandom_range(7, 0) == 0) begin
          next_pulses.job_start = 1'b1;
          slot = slot + 8'($urandom_range(2, 1));
          next_pulses.slot = slot;
          open_jobs.push_back(regs_ingest_job_id);
        end
        if (open_jobs.size() > 0 && $urandom_range(5, 0) == 0) begin
          next_pulses.stat_valid = 1'b1;
          next_pulses.stat_job_id = open_jobs.pop_front();
          next_pulses.stat_clip = ($urandom_range(15, 0) == 0) ? clip_mask(LAYERS_MAX) :
              clip_count_t'($urandom_range(300, 0));
          next_pulses.stat_sat = 24'($urandom_range(20, 0));
        end
        next_pulses.chan_frame = ($urandom_range(60, 0) == 0);
        next_pulses.samp_frame = ($urandom_range(60, 0) == 0);
        next_pulses.job_skip   = ($urandom_range(80, 0) == 0);
        if (PRIOR_INPUT) next_pulses.prior_err = ($urandom_range(60, 0) == 0);
      end
      pulses <= next_pulses;
      if ($urandom_range(150, 0) == 0) begin
        bank_state <= {bank_state_e'($urandom_range(3, 0)), bank_state_e'($urandom_range(3, 0))};
      end

      // requester
      if (bus_state == BUS_SETUP) begin
        penable <= 1'b1;
        bus_state = BUS_ACCESS;
      end else if (bus_state == BUS_IDLE || done) begin
        if ($urandom_range(2, 0) != 0) begin
          logic write;
          logic [31:0] data;
          int pick;
          pick = $urandom_range(99, 0);
          if (pick < 5) begin
            address = 12'($urandom());
          end else if (pick < 8) begin
            address = 12'($urandom_range(31, 0) << 2);
          end else if (pick < (((cycle / 2000) % 2 == 1) ? 50 : 15)) begin
            address = ADDR_STAT_POP;
          end else begin
            address = MAPPED[$urandom_range(NUM_MAPPED-1, 0)];
          end
          write = ($urandom_range(1, 0) == 1);
          data  = $urandom();
          case (address)
            ADDR_CFG0: data = random_cfg0();
            ADDR_CFG1: data = random_cfg1();
            ADDR_CFG2: data = random_cfg2();
            ADDR_CFG3: data = random_cfg3();
            ADDR_CFG4: data = random_cfg4();
            ADDR_CTRL:
            data = {
              $urandom_range(1, 0) == 0 ? 30'h0 : 30'($urandom()),
              1'($urandom_range(1, 0)),
              1'($urandom_range(5, 0) != 0)
            };
            ADDR_IRQ_STATUS: data = ($urandom_range(1, 0) == 0) ? $urandom() : 32'(IRQ_BITS);
            default: ;
          endcase
          psel <= 1'b1;
          penable <= 1'b0;
          pwrite <= write;
          paddr <= address;
          pwdata <= data;
          pstrb <= write ? (($urandom_range(3, 0) == 0) ? 4'($urandom()) : 4'hF) : 4'h0;
          bus_state = BUS_SETUP;
        end else begin
          psel <= 1'b0;
          penable <= 1'b0;
          bus_state = BUS_IDLE;
        end
      end
    end
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pulses <= '0;
    if (!rst_n) begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    idle(2);
    enable_bit   = regs_rot_enable;
    cfg3_written = 'x;
    cfg4_written = 'x;
    if (resets > 0) begin
      $display("%0d resets in random traffic", resets_done);
      if (resets_done == 0) fail("no reset in random traffic");
    end
  endtask

  task automatic test_random();
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    run_random(cycles, 0);
    $display("commits accepted %0d refused %0d at a job start %0d", u_model.commits_accepted,
             u_model.commits_refused, u_model.commits_at_start);
    $display("jobs %0d cfg taken %0d stats pushed %0d dropped %0d push with pop when full %0d",
             u_model.jobs_started, u_model.cfg_taken, u_model.stats_pushed, u_model.stats_dropped,
             u_model.push_pop_full);
    $display("lost clears %0d reads checked %0d writes %0d commits with CFG3 set %0d",
             u_model.w1c_lost, u_model.reads_checked, u_model.writes_done, u_model.commits_q1024);
    $display("commits of 5 to 8 layers accepted %0d", u_model.commits_wide);
    $display("commits with PRIOR_EN accepted %0d, PRIOR_FRAME events %0d", u_model.commits_prior,
             u_model.prior_frames);
    if (u_model.commits_accepted < 20) fail("too few accepted commits");
    if (u_model.commits_refused < 20) fail("too few refused commits");
    if (u_model.commits_at_start < 1) fail("no commit met a job start");
    if (u_model.cfg_taken < 10) fail("too few configurations taken");
    if (u_model.stats_dropped < 1) fail("no statistics entry dropped");
    if (u_model.push_pop_full < 1) fail("no push into a full fifo with a pop");
    if (u_model.w1c_lost < 1) fail("no clear met a set");
    if (u_model.reads_checked < 1000) fail("too few reads");
    if (u_model.commits_q1024 < 10) fail("too few commits with CFG3 set");
    if (LAYERS_MAX > 4 && u_model.commits_wide < 10) fail("too few commits of 5 to 8 layers");
    if (PRIOR_INPUT && u_model.commits_prior < 10) fail("too few commits with PRIOR_EN");
    if (PRIOR_INPUT && u_model.prior_frames < 10) fail("too few PRIOR_FRAME events");
  endtask

  // test selection
  initial begin
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pulses = '0;
    bank_state = {BANK_FREE, BANK_FREE};
    check_enable = 1'b0;
    errors = 0;
    enable_bit = 1'b0;
    cfg3_written = '0;
    cfg4_written = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_random";

    // the first reset comes before any clock edge, so a random start state is never sampled
    check_enable = 1'b1;
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    case (test_name)
      "regs_commit": test_commit();
      "regs_shadow": test_shadow();
      "regs_commit_meet": test_commit_meet();
      "regs_enable": test_enable();
      "regs_reuse": test_reuse();
      "regs_irq": test_irq();
      "regs_stats": test_stats();
      "regs_apb": test_apb();
      "regs_reset": test_reset();
      "regs_random": test_random();
      "regs_q1024": test_q1024();
      "regs_release": test_release();
      "regs_layers": test_layers();
      "regs_prior": test_prior();
      default: fail("unknown test");
    endcase

    idle(4);
    errors += model_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
