module tb_out_pack #(
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter bit QAM256 = 1'b1,
    parameter bit QAM1024 = 1'b0,
    parameter int LLR_W = 8,
    parameter int JOBS = 60,
    parameter int LONG_JOB = 0,
    parameter int LAYERS_MAX = 4
);

  import anp_pkg::*;

  localparam int OUT_BITS = out_bits(QAM1024, LAYERS_MAX);
  localparam int OUT_DATA_W = SOFT_OUTPUT ? OUT_BITS * LLR_W + OUT_BITS : OUT_BITS;
  localparam int WATCHDOG = 2000000 + 4 * LONG_JOB;
  localparam int STAT_MAX = (1 << STAT_CNT_W) - 1;
  localparam int CLIP_MAX = (1 << stat_cnt_width(LAYERS_MAX)) - 1;
  localparam logic [NUM_BITS_MAX-1:0] SLOT_MASK = slot_mask(QAM256, QAM1024, LAYERS_MAX);

  typedef logic [OUT_BITS-1:0][LLR_W-1:0] llr_t;

  typedef struct {
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_USER_W-1:0] user;
    logic                  last;
  } beat_t;

  typedef struct {
    int job_id;
    int clip;
    int sat;
  } stat_t;

  logic                     clk;
  logic                     rst_n;
  logic                     disp_pack_valid;
  logic                     pack_disp_ready;
  result_t                  disp_pack_res;
  llr_t                     disp_pack_llr;
  logic    [OUT_DATA_W-1:0] m_out_tdata;
  logic    [OUT_USER_W-1:0] m_out_tuser;
  logic                     m_out_tlast;
  logic                     m_out_tvalid;
  logic                     m_out_tready;
  logic                     pack_regs_stat_valid;
  logic    [  JOB_ID_W-1:0] pack_regs_stat_job_id;
  logic    [STAT_CNT_W_MAX-1:0] pack_regs_stat_clip;
  logic    [STAT_CNT_W-1:0] pack_regs_stat_sat;

  anp_out_pack #(
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LLR_W      (LLR_W),
      .LAYERS_MAX (LAYERS_MAX)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_pack_valid      (disp_pack_valid),
      .pack_disp_ready      (pack_disp_ready),
      .disp_pack_res        (disp_pack_res),
      .disp_pack_llr        (disp_pack_llr),
      .m_out_tdata          (m_out_tdata),
      .m_out_tuser          (m_out_tuser),
      .m_out_tlast          (m_out_tlast),
      .m_out_tvalid         (m_out_tvalid),
      .m_out_tready         (m_out_tready),
      .pack_regs_stat_valid (pack_regs_stat_valid),
      .pack_regs_stat_job_id(pack_regs_stat_job_id),
      .pack_regs_stat_clip  (pack_regs_stat_clip),
      .pack_regs_stat_sat   (pack_regs_stat_sat)
  );

  beat_t beat_queue[$];
  stat_t stat_queue[$];
  int    errors;
  int    cycle;
  int    beats_sent;
  int    beats_seen;
  int    stats_seen;
  int    held_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // expected beat, written from the m_out table, reserved slots zero
  function automatic beat_t expected_beat(input result_t res, input llr_t llr);
    beat_t beat;
    beat.data = '0;
    beat.user = '0;
    if (SOFT_OUTPUT) begin
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        if (SLOT_MASK[slot]) begin
          for (int position = 0; position < LLR_W; position++) begin
            beat.data[slot*LLR_W+position] = llr[slot][position];
          end
          beat.data[OUT_BITS*LLR_W+slot] = res.hard[slot];
        end
      end
      beat.user[9] = res.clip_count != 0;
    end else begin
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        beat.data[slot] = res.hard[slot] && SLOT_MASK[slot];
      end
    end
    beat.user[7:0] = res.job_id;
    beat.user[8]   = res.ped_sat;
    beat.user[10]  = res.pad;
    beat.last      = res.last;
    return beat;
  endfunction

  // the dispatcher gives reserved slots as zero, and the packer passes them through
  function automatic llr_t random_llr(input bit pad);
    int limit;
    limit = (1 << (LLR_W - 1)) - 1;
    random_llr = '0;
    if (SOFT_OUTPUT && !pad) begin
      for (int slot = 0; slot < OUT_BITS; slot++) begin
        if (SLOT_MASK[slot]) begin
          random_llr[slot] = LLR_W'($signed($urandom_range(0, 2 * limit)) - limit);
        end
      end
    end
  endfunction

  function automatic result_t random_result(input int job_id, input bit last, input bit pad);
    result_t res;
    logic [95:0] random_hard;
    res = '0;
    random_hard = '0;
    res.job_id = JOB_ID_W'(job_id);
    res.last = last;
    res.pad = pad;
    if (pad) begin
      return res;
    end
    for (int word = 0; 32 * word < OUT_BITS; word++) begin
      random_hard[32*word+:32] = $urandom;
    end
    res.hard = random_hard[NUM_BITS_MAX-1:0] & SLOT_MASK;
    res.ped_sat = $urandom_range(0, 3) == 0;
    if (SOFT_OUTPUT) begin
      res.clip_count = ($urandom_range(0, 2) == 0) ? '0 : CLIP_COUNT_W'($urandom_range(0, OUT_BITS));
    end
    return res;
  endfunction

  // m_out backpressure in phases
  int phase;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_out_tready <= 1'b0;
      phase <= 0;
    end else begin
      if ($urandom_range(0, 199) == 0) begin
        phase <= $urandom_range(0, 3);
      end
      case (phase)
        0: m_out_tready <= 1'b1;
        1: m_out_tready <= $urandom_range(0, 1) == 1;
        2: m_out_tready <= $urandom_range(0, 5) == 0;
        default: m_out_tready <= $urandom_range(0, 9) != 0;
      endcase
    end
  end

  // output checks
  always @(posedge clk) begin
    if (rst_n && m_out_tvalid && !m_out_tready) begin
      held_cycles <= held_cycles + 1;
    end
    if (rst_n && m_out_tvalid && m_out_tready) begin
      if (beat_queue.size() == 0) begin
        $error("beat without a result");
        errors++;
      end else begin
        beat_t beat;
        beat = beat_queue.pop_front();
        if (m_out_tdata !== beat.data || m_out_tuser !== beat.user || m_out_tlast !== beat.last)
        begin
          $error("beat %0d: data %h user %h last %b, expected %h %h %b", beats_seen, m_out_tdata,
                 m_out_tuser, m_out_tlast, beat.data, beat.user, beat.last);
          errors++;
        end
      end
      beats_seen <= beats_seen + 1;
    end
    if (rst_n && pack_regs_stat_valid) begin
      if (stat_queue.size() == 0) begin
        $error("statistics push without a job end");
        errors++;
      end else begin
        stat_t stat;
        stat = stat_queue.pop_front();
        if (pack_regs_stat_job_id != JOB_ID_W'(stat.job_id) || pack_regs_stat_clip != STAT_CNT_W_MAX'(
            stat.clip) || pack_regs_stat_sat != STAT_CNT_W'(stat.sat)) begin
          $error("job %0d statistics: id %0d clip %0d sat %0d, expected %0d %0d %0d", stats_seen,
                 pack_regs_stat_job_id, pack_regs_stat_clip, pack_regs_stat_sat, stat.job_id,
                 stat.clip, stat.sat);
          errors++;
        end
      end
      stats_seen <= stats_seen + 1;
    end
  end

  // the source changes on the falling edge and learns of a handshake from this flag
  logic in_taken;
  always @(posedge clk) begin
    in_taken <= disp_pack_valid && pack_disp_ready;
  end

  task automatic send(input result_t res);
    llr_t llr;
    llr             = random_llr(res.pad);
    disp_pack_valid = 1'b1;
    disp_pack_res   = res;
    disp_pack_llr   = llr;
    beat_queue.push_back(expected_beat(res, llr));
    @(negedge clk);
    while (!in_taken) begin
      @(negedge clk);
    end
    beats_sent++;
    if ($urandom_range(0, 3) == 0) begin
      disp_pack_valid = 1'b0;
      disp_pack_res   = '1;
      disp_pack_llr   = '1;
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
  endtask

  task automatic send_job(input int job_id, input int length, input bit with_pad, input bit heavy);
    stat_t   stat;
    result_t res;
    stat.job_id = job_id;
    stat.clip   = 0;
    stat.sat    = 0;
    for (int index = 0; index < length; index++) begin
      res = random_result(job_id, !with_pad && index == length - 1, 1'b0);
      if (heavy) begin
        res.ped_sat    = 1'b1;
        res.clip_count = SOFT_OUTPUT ? CLIP_COUNT_W'(OUT_BITS) : '0;
      end
      stat.clip = stat.clip + int'(res.clip_count);
      stat.sat  = stat.sat + int'(res.ped_sat);
      if (stat.clip > CLIP_MAX) begin
        stat.clip = CLIP_MAX;
      end
      if (stat.sat > STAT_MAX) begin
        stat.sat = STAT_MAX;
      end
      if (res.last) begin
        stat_queue.push_back(stat);
      end
      send(res);
    end
    if (with_pad) begin
      // pad REs carry a flag only and add nothing
      res = random_result(job_id, 1'b1, 1'b1);
      stat_queue.push_back(stat);
      send(res);
    end
  endtask

  initial begin
    errors          = 0;
    cycle           = 0;
    beats_sent      = 0;
    beats_seen      = 0;
    stats_seen      = 0;
    held_cycles     = 0;
    rst_n           = 1'b0;
    disp_pack_valid = 1'b0;
    disp_pack_res   = '0;
    disp_pack_llr   = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int job = 0; job < JOBS; job++) begin
      int length;
      case ($urandom_range(
          0, 4
      ))
        0: length = 1;
        1: length = $urandom_range(2, 5);
        default: length = $urandom_range(6, 200);
      endcase
      send_job(job % 256, length, $urandom_range(0, 4) == 0, 1'b0);
    end
    if (LONG_JOB > 0) begin
      // enough saturated REs to reach the limit of both counts
      send_job(JOBS % 256, LONG_JOB, 1'b0, 1'b1);
    end

    disp_pack_valid = 1'b0;
    wait (beat_queue.size() == 0 && stat_queue.size() == 0);
    repeat (20) @(posedge clk);

    $display("%0d beats, %0d jobs, m_out held %0d cycles", beats_seen, stats_seen, held_cycles);
    if (beats_seen != beats_sent || m_out_tvalid) begin
      $error("sent %0d beats, saw %0d", beats_sent, beats_seen);
      errors++;
    end
    if (held_cycles == 0) begin
      $error("m_out backpressure was not exercised");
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
