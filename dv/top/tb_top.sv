module tb_top #(
    parameter int unsigned NUM_LANES = 2,
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter bit QAM256 = 1'b1,
    parameter bit QAM1024 = 1'b0,
    parameter int unsigned KMAX = 32,
    parameter int unsigned LLR_W = 8,
    parameter int unsigned GROUPS_PER_BANK = 1024,
    parameter int unsigned LAYERS_MAX = 4,
    parameter bit PRIOR_INPUT = 1'b0
);

  import anp_pkg::*;

  localparam int OUT_SLOTS = out_bits(QAM1024, LAYERS_MAX);
  localparam int OUT_DATA_W = SOFT_OUTPUT ? OUT_SLOTS * LLR_W + OUT_SLOTS : OUT_SLOTS;
  localparam int PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W);
  localparam int RESET_CYCLES = 8;
  localparam longint unsigned DRAIN_TIMEOUT = 5000;
  localparam int END_TIMEOUT = 20000;
  localparam longint unsigned TRAFFIC_TIMEOUT = 20000;
  localparam int CHAN_GROUP_BEATS = beats_per_group(LAYERS_MAX);
  localparam longint unsigned QR_INTERVAL = longint'(CHAN_GROUP_BEATS);
  localparam int BANK_FREE = 0;
  localparam int BANK_FILL = 1;
  localparam int BANK_READY = 2;
  localparam int CUT_QR = 1;
  localparam int CUT_CHAN_FULL = 2;
  localparam int CUT_ENABLE_HELD = 3;

  typedef struct {
    byte kind;
    int line;
    logic [SAMP_DATA_W-1:0] data;
    logic [PRIOR_DATA_W-1:0] prior;
    logic [CHAN_USER_W-1:0] user;
    logic last;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] word;
    logic [3:0] strb;
    int result;
    int timeout;
    int chan_at;
    int samp_at;
    int prior_at;
    int stall;
    int irq_high;
    bit write;
    int cut_phase;
    int hold;
    int state;
    int delay;
    int reasons;
    bit has_reasons;
  } event_t;

  typedef struct {
    longint unsigned cycle;
    bit chan_ready;
    bit samp_ready;
    bit chan_taken;
    bit samp_taken;
    bit prior_ready;
    bit prior_taken;
  } sample_t;

  logic clk;
  logic rst_n;

  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic [CHAN_DATA_W-1:0] s_chan_tdata;
  logic [CHAN_USER_W-1:0] s_chan_tuser;
  logic s_chan_tlast;
  logic s_chan_tvalid;
  logic s_chan_tready;

  logic [SAMP_DATA_W-1:0] s_samp_tdata;
  logic [SAMP_USER_W-1:0] s_samp_tuser;
  logic s_samp_tlast;
  logic s_samp_tvalid;
  logic s_samp_tready;

  logic [PRIOR_DATA_W-1:0] s_prior_tdata;
  logic [7:0] s_prior_tuser;
  logic s_prior_tlast;
  logic s_prior_tvalid;
  logic s_prior_tready;
  logic prior_tvalid;
  bit prior_noise;

  logic [OUT_DATA_W-1:0] m_out_tdata;
  logic [OUT_USER_W-1:0] m_out_tuser;
  logic m_out_tlast;
  logic m_out_tvalid;
  logic m_out_tready;

  logic irq;

  event_t events[$];
  string test_dir;
  string case_name;
  longint model_seed;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned max_cycles = 3_000_000;
  longint unsigned stall_limit = 20_000;
  longint unsigned last_progress;
  int unsigned released_cycles;
  bit out_active;
  bit early_guard;
  int early_line = 0;
  bit early_samp_guard;
  int early_samp_line = 0;
  bit out_quiet;
  bit irq_quiet;
  longint unsigned chan_group_end_cycle;
  int unsigned traffic_resets;
  bit measure = 1'b0;
  longint unsigned latency_limit = 0;
  bit stall_free = 1'b0;
  bit samp_rate = 1'b0;
  longint unsigned chan_taken_cycle = 0;
  longint unsigned apb_done_cycle = 0;
  longint unsigned samp_taken_cycle = 0;
  longint unsigned prior_taken_cycle = 0;
  longint unsigned out_taken_cycle = 0;
  bit recording = 1'b0;
  sample_t samples[$];
  bit pushed_early[int];
  int unsigned release_gaps[2];
  int unsigned release_checks = 0;
  bit edge_cleared = 1'b0;
  bit edge_held[2];
  int unsigned edge_chan_accepted;
  int unsigned edge_samp_accepted;

  int unsigned bg_pct = 0;
  int unsigned bg_error_pct = 0;
  bit bg_pop;
  bit reg_check;
  semaphore apb_lock = new(1);
  longint unsigned release_cycle;
  int unsigned release_limit = 8;

  longint unsigned samp_accept_cycle[$];
  bit samp_accept_last[$];
  longint unsigned samp_stalls_before[$];
  longint unsigned samp_stall_cycles;
  longint unsigned prior_accept_cycle[$];
  longint unsigned prior_stalls_before[$];
  longint unsigned prior_stall_cycles;
  int prior_listed = 0;
  real interval_limit = 0.0;
  longint unsigned chan_group_cycle[$];
  longint unsigned chan_stalls_before[$];
  longint unsigned chan_stall_cycles;
  bit chan_stall_free = 1'b0;
  int unsigned case_layers_max = LAYERS_MAX;

  // job changes on s_samp
  int unsigned change_min = 0;
  int unsigned change_count = 0;
  int unsigned change_held_count = 0;
  int unsigned change_in_flight_min = 32'hFFFF_FFFF;
  int unsigned change_samp_total = 0;
  int unsigned change_out_total = 0;
  int unsigned change_targets[$];
  bit change_helds[$];
  bit change_ended = 1'b0;

  // samples against the end of their job's channel
  bit samp_after_chan = 1'b0;
  int unsigned chan_beat = 0;
  bit chan_group_last = 1'b0;
  bit chan_job_open = 1'b0;
  int chan_job_slot = 0;
  longint unsigned chan_end_cycle[int];
  longint unsigned samp_first_cycle[int];
  int unsigned samp_after_chan_checked = 0;
  int unsigned samp_after_chan_jobs = 0;
  int unsigned samp_after_chan_failures = 0;
  longint samp_after_chan_min = 0;

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // dut
  anp_top #(
      .NUM_LANES(NUM_LANES),
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256(QAM256),
      .QAM1024(QAM1024),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .GROUPS_PER_BANK(GROUPS_PER_BANK),
      .LAYERS_MAX(LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_chan_tdata(s_chan_tdata),
      .s_chan_tuser(s_chan_tuser),
      .s_chan_tlast(s_chan_tlast),
      .s_chan_tvalid(s_chan_tvalid),
      .s_chan_tready(s_chan_tready),
      .s_samp_tdata(s_samp_tdata),
      .s_samp_tuser(s_samp_tuser),
      .s_samp_tlast(s_samp_tlast),
      .s_samp_tvalid(s_samp_tvalid),
      .s_samp_tready(s_samp_tready),
      .s_prior_tdata(s_prior_tdata),
      .s_prior_tuser(s_prior_tuser),
      .s_prior_tlast(s_prior_tlast),
      .s_prior_tvalid(s_prior_tvalid),
      .s_prior_tready(s_prior_tready),
      .m_out_tdata(m_out_tdata),
      .m_out_tuser(m_out_tuser),
      .m_out_tlast(m_out_tlast),
      .m_out_tvalid(m_out_tvalid),
      .m_out_tready(m_out_tready),
      .irq(irq)
  );

  // drivers and checker
  tb_top_apb_driver u_apb (
      .clk(clk),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_top_stream_driver #(
      .DATA_W(CHAN_DATA_W),
      .USER_W(CHAN_USER_W)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_chan_tdata),
      .tuser(s_chan_tuser),
      .tlast(s_chan_tlast),
      .tvalid(s_chan_tvalid),
      .tready(s_chan_tready)
  );

  // +samp_delay=N and +prior_delay=N put each stream on a fixed schedule of one beat every
  // +samp_period or +prior_period cycles, whatever the block refuses, with its first beat held
  // back by N cycles, which sets the phase between the two streams of a prior job
  tb_top_stream_driver #(
      .DATA_W    (SAMP_DATA_W),
      .USER_W    (SAMP_USER_W),
      .PERIOD_ARG("samp_period=%d"),
      .DELAY_ARG ("samp_delay=%d")
  ) u_samp (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_samp_tdata),
      .tuser(s_samp_tuser),
      .tlast(s_samp_tlast),
      .tvalid(s_samp_tvalid),
      .tready(s_samp_tready)
  );

  // The default build ties s_prior_tvalid low, as its integration does. With +prior_noise it
  // toggles at random there instead, with random data, which the block must ignore.
  tb_top_stream_driver #(
      .DATA_W    (PRIOR_DATA_W),
      .USER_W    (8),
      .PERIOD_ARG("prior_period=%d"),
      .GAP_ARG   ("prior_gap_pct=%d"),
      .DELAY_ARG ("prior_delay=%d")
  ) u_prior (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_prior_tdata),
      .tuser(s_prior_tuser),
      .tlast(s_prior_tlast),
      .tvalid(prior_tvalid),
      .tready(s_prior_tready)
  );

  logic noise_tvalid = 1'b0;
  int unsigned noise_cycles = 0;
  int unsigned noise_taken = 0;
  always @(posedge clk) begin
    if (rst_n && noise_tvalid) noise_cycles++;
    if (rst_n && noise_tvalid && s_prior_tready !== 1'b0) noise_taken++;
    #1 noise_tvalid <= prior_noise && 1'($urandom);
  end
  assign s_prior_tvalid = PRIOR_INPUT ? prior_tvalid : noise_tvalid;

  tb_top_out_checker #(
      .DATA_W(OUT_DATA_W),
      .NUM_SLOTS(OUT_SLOTS),
      .USER_W(OUT_USER_W),
      .LLR_W(LLR_W),
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .active(out_active),
      .tdata(m_out_tdata),
      .tuser(m_out_tuser),
      .tlast(m_out_tlast),
      .tvalid(m_out_tvalid),
      .tready(m_out_tready)
  );

  tb_top_reg_checker #(
      .NUM_LANES(NUM_LANES),
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256(QAM256),
      .QAM1024(QAM1024),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .GROUPS_PER_BANK(GROUPS_PER_BANK),
      .LAYERS_MAX(LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .chan_ready(s_chan_tready),
      .samp_ready(s_samp_tready),
      .prior_ready(s_prior_tready),
      .chan_taken(s_chan_tvalid && s_chan_tready),
      .samp_taken(s_samp_tvalid && s_samp_tready),
      .out_taken(m_out_tvalid && m_out_tready),
      .out_last(m_out_tlast),
      .out_job(m_out_tuser[7:0]),
      .irq(irq)
  );

  // watchdogs, reset outputs and probes
  initial begin
    cycle = 0;
    last_progress = 0;
    released_cycles = 32'hFFFF_FFFF;
    samp_stall_cycles = 0;
    prior_stall_cycles = 0;
    chan_stall_cycles = 0;
    forever begin
      @(posedge clk);
      cycle++;

      if ((s_chan_tvalid && s_chan_tready) || (s_samp_tvalid && s_samp_tready) ||
          (s_prior_tvalid && s_prior_tready) || (m_out_tvalid && m_out_tready) ||
          (psel && penable && pready)) begin
        last_progress = cycle;
      end
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", max_cycles);
      if (cycle - last_progress > stall_limit) begin
        $fatal(
            1,
            "watchdog: no transfer for %0d cycles (s_chan %0d, s_samp %0d, s_prior %0d, m_out %0d of %0d)",
            stall_limit, u_chan.accepted, u_samp.accepted, u_prior.accepted, u_out.received,
            u_out.expected.size());
      end

      // held low in reset and through the first cycle after release, except at the first edge
      // of the reset from the random start
      if ((!rst_n && cycle > 1) || released_cycles <= 1) begin
        check_reset_outputs(
            !rst_n || released_cycles == 0 ? "in reset" : "first cycle after reset");
      end
      if (!rst_n) released_cycles = 0;
      else if (released_cycles < 2) released_cycles++;

      // after reset, irq stays low up to a write of IRQ_ENABLE and m_out up to an s_samp beat
      if (irq_quiet && irq !== 1'b0) begin
        $error("irq high after reset before any write of IRQ_ENABLE");
        errors++;
      end
      if (out_quiet && m_out_tvalid !== 1'b0) begin
        $error("m_out_tvalid high after reset before any s_samp beat was taken");
        errors++;
      end
      if (!rst_n) begin
        irq_quiet = 1'b1;
        out_quiet = 1'b1;
      end else begin
        if (psel && penable && pready && pwrite && paddr == 12'h014) irq_quiet = 1'b0;
        if (s_samp_tvalid && s_samp_tready) out_quiet = 1'b0;
        if (s_chan_tvalid && s_chan_tready && s_chan_tlast) chan_group_end_cycle = cycle;
        if (s_chan_tvalid && s_chan_tready) chan_taken_cycle = cycle;
        if (psel && penable && pready) apb_done_cycle = cycle;
        if (m_out_tvalid && m_out_tready) out_taken_cycle = cycle;
        if (recording) begin
          samples.push_back('{cycle, s_chan_tready, s_samp_tready, s_chan_tvalid && s_chan_tready,
                            s_samp_tvalid && s_samp_tready, s_prior_tready,
                            s_prior_tvalid && s_prior_tready});
        end
      end
      if (rst_n && released_cycles == 1) release_cycle = cycle;

      // a build without the prior input holds s_prior_tready low, whatever its inputs
      if (!PRIOR_INPUT && s_prior_tready !== 1'b0) begin
        $error("s_prior_tready %b in a build without PRIOR_INPUT", s_prior_tready);
        errors++;
      end

      if (early_guard && s_chan_tvalid && s_chan_tready) begin
        $error("s_chan beat of stimulus line %0d taken before the accesses listed ahead of it",
               early_line);
        errors++;
      end
      if (early_samp_guard && s_samp_tvalid && s_samp_tready) begin
        $error("s_samp beat of stimulus line %0d taken before the events listed ahead of it",
               early_samp_line);
        errors++;
      end

      // the s_samp stage takes at most one beat every 2 cycles
      if (rst_n && s_samp_tvalid && s_samp_tready) begin
        if (samp_rate && samp_taken_cycle != 0 && cycle - samp_taken_cycle < 2) begin
          $error("s_samp beats taken in cycles %0d and %0d", samp_taken_cycle, cycle);
          errors++;
        end
        samp_taken_cycle = cycle;
      end

      // the s_prior stage takes its next beat in the cycle after its beat leaves, in every test
      if (rst_n && s_prior_tvalid && s_prior_tready) begin
        if (prior_taken_cycle != 0 && cycle - prior_taken_cycle < 2) begin
          $error("s_prior beats taken in cycles %0d and %0d", prior_taken_cycle, cycle);
          errors++;
        end
        prior_taken_cycle = cycle;
      end

      if (rst_n) track_job_change();
      if (samp_after_chan) track_samp_after_chan();

      if (rst_n && s_chan_tvalid) begin
        if (!s_chan_tready) chan_stall_cycles++;
        else if (s_chan_tlast) begin
          chan_group_cycle.push_back(cycle);
          chan_stalls_before.push_back(chan_stall_cycles);
        end
      end

      if (rst_n && s_samp_tvalid) begin
        if (s_samp_tready) begin
          samp_accept_cycle.push_back(cycle);
          samp_accept_last.push_back(s_samp_tlast);
          samp_stalls_before.push_back(samp_stall_cycles);
        end else begin
          samp_stall_cycles++;
        end
      end

      if (rst_n && PRIOR_INPUT && s_prior_tvalid) begin
        if (s_prior_tready) begin
          prior_accept_cycle.push_back(cycle);
          prior_stalls_before.push_back(prior_stall_cycles);
        end else begin
          prior_stall_cycles++;
        end
      end
    end
  end

  // A job change counts when the first s_samp beat after a tlast is taken with at least
  // change_min vectors of earlier jobs short of m_out, and m_out holds a beat at least once
  // before the last of them leaves.
  function automatic void track_job_change();
    if (change_min == 0) return;
    if (m_out_tvalid && m_out_tready) change_out_total++;
    if (m_out_tvalid && !m_out_tready) begin
      foreach (change_helds[n]) change_helds[n] = 1'b1;
    end
    while (change_targets.size() != 0 && change_out_total >= change_targets[0]) begin
      if (change_helds[0]) change_held_count++;
      void'(change_targets.pop_front());
      void'(change_helds.pop_front());
    end
    if (s_samp_tvalid && s_samp_tready) begin
      if (change_ended) begin
        int unsigned in_flight = change_samp_total - change_out_total;
        change_count++;
        $display("job change %0d in cycle %0d: %0d vectors in flight, m_out %s", change_count,
                 cycle, in_flight, m_out_tvalid && !m_out_tready ? "held" : "not held");
        if (in_flight < change_in_flight_min) change_in_flight_min = in_flight;
        if (in_flight >= change_min) begin
          change_targets.push_back(change_samp_total);
          change_helds.push_back(m_out_tvalid && !m_out_tready);
        end
      end
      change_samp_total++;
      change_ended = s_samp_tlast;
    end
  endfunction

  // A job's bank turns READY only when the QR unit has written the job's last group, which the
  // ingest takes from the s_chan stage in the cycle after the port accepted its last beat at the
  // earliest. READY shows from the cycle after that write, and s_samp_tready follows it one cycle
  // late, so no sample of the job can be taken before the third cycle after that beat.
  localparam longint SAMP_AFTER_CHAN_MIN = 3;

  // jobs are told apart by slot number, so the check suits cases without framing errors
  function automatic void track_samp_after_chan();
    int slot;
    if (!rst_n) begin
      chan_beat = 0;
      chan_job_open = 1'b0;
      chan_end_cycle.delete();
      samp_first_cycle.delete();
      return;
    end
    if (s_chan_tvalid && s_chan_tready) begin
      slot = int'(s_chan_tuser[24:17]);
      if (chan_beat == 0) chan_group_last = s_chan_tuser[16];
      if (!chan_job_open || slot != chan_job_slot) begin
        chan_end_cycle.delete(slot);
        samp_first_cycle.delete(slot);
        chan_job_open = 1'b1;
        chan_job_slot = slot;
        $display("slot %0d: first s_chan beat taken in cycle %0d", slot, cycle);
      end
      if (s_chan_tlast) begin
        chan_beat = 0;
        if (chan_group_last) begin
          chan_end_cycle[slot] = cycle;
          chan_job_open = 1'b0;
          if (samp_first_cycle.exists(slot)) begin
            $display(
                "slot %0d: last s_chan beat taken in cycle %0d, %0d cycles after the first s_samp beat",
                slot, cycle, cycle - samp_first_cycle[slot]);
          end
        end
      end else begin
        chan_beat++;
      end
    end
    if (s_samp_tvalid && s_samp_tready) begin
      longint margin;
      slot = int'(s_samp_tuser);
      samp_after_chan_checked++;
      margin = chan_end_cycle.exists(slot) ? longint'(cycle - chan_end_cycle[slot]) : -1;
      if (!samp_first_cycle.exists(slot)) begin
        samp_first_cycle[slot] = cycle;
        if (chan_end_cycle.exists(slot)) begin
          $display(
              "slot %0d: first s_samp beat taken in cycle %0d, %0d cycles after the last s_chan beat",
              slot, cycle, margin);
        end else begin
          $display("slot %0d: first s_samp beat taken in cycle %0d, before the last s_chan beat",
                   slot, cycle);
        end
        if (samp_after_chan_jobs == 0 || margin < samp_after_chan_min) begin
          samp_after_chan_min = margin;
        end
        samp_after_chan_jobs++;
      end
      if (margin < SAMP_AFTER_CHAN_MIN) begin
        samp_after_chan_failures++;
        errors++;
        if (samp_after_chan_failures <= 8) begin
          string when = margin < 0 ? "before the last s_chan beat of its job" : $sformatf(
              "%0d cycles after the last s_chan beat of its job, at least %0d expected",
              margin,
              SAMP_AFTER_CHAN_MIN
          );
          $error("s_samp beat %0d of slot %0d taken in cycle %0d, %s", samp_after_chan_checked - 1,
                 slot, cycle, when);
        end
      end
    end
  endfunction

  task automatic report_samp_after_chan();
    $display("MEASURE samp_after_chan_jobs=%0d", samp_after_chan_jobs);
    $display("MEASURE samp_after_chan_min_cycles=%0d", samp_after_chan_min);
    $display("MEASURE samp_after_chan_early_beats=%0d", samp_after_chan_failures);
    if (samp_after_chan_checked == 0) begin
      $error("+samp_after_chan: no s_samp beat was checked");
      errors++;
    end
  endtask

  task automatic report_job_changes();
    $display("MEASURE job_changes=%0d", change_count);
    $display("MEASURE job_change_in_flight_min=%0d", change_in_flight_min);
    $display("MEASURE job_changes_in_flight_held=%0d", change_held_count);
    if (change_count == 0 || change_held_count != change_count) begin
      $error("%0d of %0d job changes met %0d vectors in flight and a held m_out",
             change_held_count, change_count, change_min);
      errors++;
    end
  endtask

  // ready outputs move only in the time step of a rising edge
  bit ready_check;
  time edge_time;
  int unsigned ready_changes;

  always @(posedge clk) edge_time = $time;

  function automatic string inputs_changed_now();
    string names = "";
    if (u_chan.changed_at == $time) names = {names, " s_chan"};
    if (u_samp.changed_at == $time) names = {names, " s_samp"};
    if (u_prior.changed_at == $time) names = {names, " s_prior"};
    if (u_out.changed_at == $time) names = {names, " m_out_tready"};
    if (u_apb.changed_at == $time) names = {names, " apb"};
    return names == "" ? " none" : names;
  endfunction

  // the drivers change every input one or more time units after the edge, and a fall of rst_n
  // clears the ready flops asynchronously, which is the only change allowed between edges
  always @(s_chan_tready or s_samp_tready or s_prior_tready) begin
    if (ready_check && rst_n && $time != edge_time) begin
      ready_changes++;
      errors++;
      if (ready_changes <= 8) begin
        $error("%s changed %0t after the edge of cycle %0d, inputs changed then:%s (%s)",
               $sformatf("s_chan_tready %b s_samp_tready %b s_prior_tready %b", s_chan_tready,
                         s_samp_tready, s_prior_tready),
               $time - edge_time, cycle, inputs_changed_now(),
               $sformatf("s_chan tvalid %b tuser %07h, s_samp tvalid %b tuser %02h", s_chan_tvalid,
                         s_chan_tuser, s_samp_tvalid, s_samp_tuser));
      end
    end
  end

  // stimulus and expected files
  function automatic int field_position(input string line, input string field);
    for (int position = 0; position + field.len() <= line.len(); position++) begin
      if (line.substr(position, position + field.len() - 1) == field) return position;
    end
    return -1;
  endfunction

  function automatic int word_count(input string line);
    int words;
    bit in_word;
    words   = 0;
    in_word = 1'b0;
    for (int position = 0; position < line.len(); position++) begin
      bit blank;
      blank = line[position] inside {" ", "\t", "\n", "\r"};
      if (!blank && !in_word) words++;
      in_word = !blank;
    end
    return words;
  endfunction

  task automatic load_files();
    string path;
    string line;
    string name;
    int fd;
    int line_number = 0;
    int count;
    int header_fields;
    int qam1024_position;
    int layers_position;
    int prior_position;
    int build[9];
    event_t item;
    int case_beats;
    int case_slots;
    int beat_index = 0;
    logic [OUT_DATA_W-1:0] out_data;
    logic [OUT_USER_W-1:0] out_user;
    logic out_last;
    logic [7:0] kind;

    case_beats = int'(beats_per_group(case_layers_max));
    case_slots = int'(out_bits(QAM1024, case_layers_max));
    path = {test_dir, "/", case_name, ".stim"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (line.len() < 1) continue;
      kind = line[0];
      item = '{default: 0};
      item.kind = kind;
      item.line = line_number;
      case (kind)
        "#": begin
          // qam1024, layers_max and prior_input are named only in the builds that set them
          build[6] = 0;
          build[7] = 4;
          build[8] = 0;
          qam1024_position = field_position(line, "qam1024=");
          layers_position = field_position(line, "layers_max=");
          prior_position = field_position(line, "prior_input=");
          header_fields = 8 + int'(qam1024_position >= 0) + int'(layers_position >= 0) +
              int'(prior_position >= 0);
          count = $sscanf(
              line,
              "# %s seed %d build num_lanes=%d soft=%d qam256=%d kmax=%d llr_w=%d groups_per_bank=%d",
              name,
              model_seed,
              build[0],
              build[1],
              build[2],
              build[3],
              build[4],
              build[5]
          );
          if (qam1024_position >= 0) begin
            count += $sscanf(line.substr(qam1024_position, line.len() - 1), "qam1024=%d", build[6]);
          end
          if (layers_position >= 0) begin
            count += $sscanf(line.substr(layers_position, line.len() - 1), "layers_max=%d", build[7]);
          end
          if (prior_position >= 0) begin
            count += $sscanf(line.substr(prior_position, line.len() - 1), "prior_input=%d", build[8]);
          end
          if (count != header_fields || name != case_name) begin
            $fatal(1, "%s:%0d: header not understood", path, line_number);
          end
          if (build[0] != NUM_LANES || build[1] != int'(SOFT_OUTPUT) || build[2] != int'(QAM256) ||
              build[3] != KMAX || build[4] != LLR_W || build[5] != GROUPS_PER_BANK ||
              build[6] != int'(QAM1024) || build[7] != int'(case_layers_max) ||
              build[8] != int'(PRIOR_INPUT)) begin
            $fatal(1, "%s was generated for another build: %s", path, line);
          end
          continue;
        end
        "C": count = $sscanf(line, "C %h %h %d", item.data, item.user, item.last) - 3;
        "S": count = $sscanf(line, "S %h %h %d", item.data, item.user, item.last) - 3;
        "B": count = $sscanf(line, "B %h %h %d", item.prior, item.user, item.last) - 3;
        "W":
        count = $sscanf(line, "W %h %h %h %d", item.addr, item.word, item.strb, item.result) - 4;
        "R": count = $sscanf(line, "R %h %h %d", item.addr, item.word, item.result) - 3;
        "Q": count = $sscanf(line, "Q %d", item.result) - 1;
        "D": count = $sscanf(line, "D %d %d", item.result, item.timeout) - 2;
        "X": count = 0;
        "P": begin
          item.kind = "W";
          item.hold = 1;
          count = $sscanf(line, "P %h %h %h %d", item.addr, item.word, item.strb, item.result) - 4;
        end
        "V": begin
          item.kind = "R";
          item.hold = 1;
          count = $sscanf(line, "V %h", item.addr) - 1;
        end
        "A":
        count = $sscanf(line, "A %d %h %h %h %d", item.write, item.addr, item.word, item.strb,
                        item.result) - 5;
        // as A, with the s_chan beat taken in the cycle after the access completes
        "N": begin
          item.delay = 1;
          count = $sscanf(line, "N %d %h %h %h %d", item.write, item.addr, item.word, item.strb,
                          item.result) - 5;
        end
        "Z":
        count = $sscanf(
            line,
            "Z %d %d %d %h %h %h %d",
            item.cut_phase,
            item.hold,
            item.write,
            item.addr,
            item.word,
            item.strb,
            item.result
        ) - 7;
        "K": begin
          if ($sscanf(line, "K %h", item.reasons) != 1 || events.size() == 0) begin
            $fatal(1, "%s:%0d: line not understood: %s", path, line_number, line);
          end
          events[$].reasons = item.reasons;
          events[$].has_reasons = 1'b1;
          continue;
        end
        "J": begin
          int fields[9];
          if ($sscanf(
                  line,
                  "J %d %d %d %d %d %d %d %d %d",
                  fields[0],
                  fields[1],
                  fields[2],
                  fields[3],
                  fields[4],
                  fields[5],
                  fields[6],
                  fields[7],
                  fields[8]
              ) != 9) begin
            $fatal(1, "%s:%0d: line not understood: %s", path, line_number, line);
          end
          u_regs.add_job(fields);
          continue;
        end
        "T": begin
          int stat[4];
          if ($sscanf(line, "T %d %d %d %d", stat[0], stat[1], stat[2], stat[3]) != 4) begin
            $fatal(1, "%s:%0d: line not understood: %s", path, line_number, line);
          end
          u_regs.add_stats(stat[0], stat[1], stat[2], stat[3]);
          continue;
        end
        // the fifth field, s_prior beats to wait for, is left out where it is zero
        "Y": begin
          if (word_count(line) == 6) begin
            count = $sscanf(line, "Y %d %d %d %d %d", item.chan_at, item.samp_at, item.stall,
                            item.irq_high, item.prior_at) - 5;
          end else begin
            count = $sscanf(line, "Y %d %d %d %d", item.chan_at, item.samp_at, item.stall,
                            item.irq_high) - 4;
          end
        end
        "E": count = $sscanf(line, "E %d %h", item.timeout, item.word) - 2;
        "L":
        count = $sscanf(
            line,
            "L %d %d %h %h %h %d",
            item.chan_at,
            item.write,
            item.addr,
            item.word,
            item.strb,
            item.result
        ) - 6;
        "F": count = $sscanf(line, "F %d %d", item.result, item.timeout) - 2;
        "G": count = $sscanf(line, "G %d %d %d", item.word, item.chan_at, item.samp_at) - 3;
        "U":
        count = $sscanf(
            line,
            "U %d %d %d %d %d %d %d %d %d %h %h %h %d",
            item.chan_at,
            item.samp_at,
            item.stall,
            item.irq_high,
            item.state,
            item.delay,
            item.cut_phase,
            item.hold,
            item.write,
            item.addr,
            item.word,
            item.strb,
            item.result
        ) - 13;
        default: count = -1;
      endcase
      if (count != 0) $fatal(1, "%s:%0d: line not understood: %s", path, line_number, line);

      // a case written for shorter groups gets zero beats up to the group end of this build
      if (item.kind == "C" && case_beats < CHAN_GROUP_BEATS) begin
        if (item.last && beat_index == case_beats - 1) begin
          item.last = 1'b0;
          events.push_back(item);
          for (int n = case_beats; n < CHAN_GROUP_BEATS; n++) begin
            item.data = '0;
            item.last = n == CHAN_GROUP_BEATS - 1;
            events.push_back(item);
          end
          beat_index = 0;
          continue;
        end
        beat_index = item.last ? 0 : beat_index + 1;
      end
      events.push_back(item);
    end
    $fclose(fd);

    path = {test_dir, "/", case_name, ".exp"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() >= 1 && line[0] == "X") begin
        u_out.mark_cut();
        continue;
      end
      if (line.len() < 1 || line[0] != "O") continue;
      if ($sscanf(line, "O %h %h %d", out_data, out_user, out_last) != 3) begin
        $fatal(1, "%s: line not understood: %s", path, line);
      end
      if (case_slots != OUT_SLOTS) out_data = widened_out(out_data, case_slots);
      u_out.push(out_data, out_user, out_last);
    end
    $fclose(fd);
    $display("case %s, model seed %0d: %0d events, %0d m_out beats expected", case_name,
             model_seed, events.size(), u_out.expected.size());
  endtask

  // LLRs and hard bits of a beat with fewer slots, placed at the same slots of this build's beat
  function automatic logic [OUT_DATA_W-1:0] widened_out(input logic [OUT_DATA_W-1:0] data,
                                                        input int slots);
    logic [OUT_DATA_W-1:0] wide = '0;
    int hard_from = SOFT_OUTPUT ? slots * LLR_W : 0;
    int hard_to = SOFT_OUTPUT ? OUT_SLOTS * LLR_W : 0;
    for (int slot = 0; slot < slots; slot++) begin
      if (SOFT_OUTPUT) wide[slot*LLR_W+:LLR_W] = data[slot*LLR_W+:LLR_W];
      wide[hard_to+slot] = data[hard_from+slot];
    end
    return wide;
  endfunction

  function automatic void check_reset_outputs(input string when);
    if (s_chan_tready !== 1'b0 || s_samp_tready !== 1'b0 || s_prior_tready !== 1'b0 ||
        m_out_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0) begin
      $error(
          "%s: s_chan_tready %b s_samp_tready %b s_prior_tready %b m_out_tvalid %b pready %b irq %b, all must be low",
          when, s_chan_tready, s_samp_tready, s_prior_tready, m_out_tvalid, pready, irq);
      errors++;
    end
  endfunction

  // rst_n falls between edges and rises before the first cycle after reset
  task automatic pulse_reset();
    if ($time == 0) #1;
    else @(negedge clk);
    rst_n = 1'b0;
    out_active = 1'b1;
    if ($time > 1) begin
      #1 check_reset_outputs("as reset is asserted");
    end
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit is_commit(input event_t item);
    return (item.kind == "W" || (item.kind inside {"A", "N", "Z"} && item.write)) &&
        item.addr == 12'h008 && item.strb[0] && item.word[1];
  endfunction

  // offer the next s_chan beat in the first cycle after reset, unless a commit ahead of it
  // could let the block take it before the accesses that follow the commit
  task automatic offer_early(input int from, output int index);
    index = -1;
    for (int n = from; n < events.size(); n++) begin
      if (events[n].kind == "C") begin
        index = n;
        break;
      end
      if (events[n].kind inside {"S", "D", "X", "Y", "A", "N", "Z", "L", "F", "G", "U"}) break;
      if (is_commit(events[n]) && n + 1 < events.size() && events[n+1].kind != "C") break;
    end
    if (index >= 0) begin
      u_chan.push(events[index].data[CHAN_DATA_W-1:0], events[index].user, events[index].last,
                  1'b1);
      early_guard = 1'b1;
      early_line  = events[index].line;
    end
  endtask

  // the same for s_samp, unless an access listed after an s_chan beat comes ahead of the beat,
  // because a bank could turn READY and let the block take the beat before that access
  task automatic offer_early_samp(input int from, output int index);
    bit chan_seen = 1'b0;
    index = -1;
    for (int n = from; n < events.size(); n++) begin
      if (events[n].kind == "S") begin
        index = n;
        break;
      end
      if (events[n].kind inside {"D", "Q", "X", "Y", "A", "N", "Z", "L", "F", "G", "U"}) break;
      if (events[n].kind == "B") continue;
      if (events[n].kind == "C") chan_seen = 1'b1;
      else if (chan_seen) break;
    end
    if (index >= 0) begin
      u_samp.push(events[index].data, events[index].user[SAMP_USER_W-1:0], events[index].last,
                  1'b1);
      early_samp_guard = 1'b1;
      early_samp_line  = events[index].line;
    end
  endtask

  // returns at a falling edge, as every step of run_events does
  task automatic wait_streams(input int chan_count, input int samp_count, input int prior_count);
    while (u_chan.accepted < chan_count || u_samp.accepted < samp_count ||
           int'(u_prior.accepted) < prior_count) begin
      @(negedge clk);
    end
  endtask

  task automatic drain(input event_t item);
    longint unsigned limit;
    longint unsigned ready = 64'(u_out.ready_pct == 0 ? 1 : u_out.ready_pct);
    longint unsigned missing = 64'(item.result - int'(u_out.received));
    limit = cycle + (DRAIN_TIMEOUT + 16 * missing) * 100 / ready;
    while (u_out.received < item.result) begin
      @(negedge clk);
      if (cycle > limit) begin
        $fatal(1, "line %0d: drain timed out with %0d of %0d m_out beats", item.line,
               u_out.received, item.result);
      end
    end
    repeat (item.timeout) @(negedge clk);
  endtask

  // the case asks for the state it resets in, so a reset that misses it fails
  task automatic check_traffic_state(input event_t item, input int chan_base, input int samp_base,
                                     input int samp_listed, input int prior_base,
                                     input int prior_phase);
    int chan_taken = int'(u_chan.accepted) - chan_base;
    int samp_taken = int'(u_samp.accepted) - samp_base;
    int prior_taken = int'(u_prior.accepted) - prior_base;
    $display(
        "reset %0d in traffic at cycle %0d: %0d s_chan, %0d of %0d s_samp and %0d of %0d s_prior beats taken, %0d m_out beats out",
        traffic_resets, cycle, chan_taken, samp_taken, samp_listed, prior_taken, prior_phase,
        u_out.received);
    if (item.prior_at > 0 && prior_taken >= prior_phase) begin
      $error("reset %0d: every s_prior beat of the phase was taken", traffic_resets);
      errors++;
    end
    if (item.chan_at > 0 && item.state == 0) begin
      if (chan_taken % CHAN_GROUP_BEATS == 0) begin
        $error("reset %0d: s_chan is at a group boundary", traffic_resets);
        errors++;
      end
      if (cycle - chan_group_end_cycle > QR_INTERVAL) begin
        $error("reset %0d: no s_chan group ended in the last %0d cycles, the QR unit can be idle",
               traffic_resets, QR_INTERVAL);
        errors++;
      end
    end
    if (item.samp_at > 0 && samp_taken >= samp_listed) begin
      $error("reset %0d: every s_samp beat of the phase was taken", traffic_resets);
      errors++;
    end
    if (item.stall > 0 && (m_out_tvalid !== 1'b1 || m_out_tready !== 1'b0)) begin
      $error("reset %0d: m_out is not held with a beat waiting", traffic_resets);
      errors++;
    end
    if (item.irq_high != 0 && irq !== 1'b1) begin
      $error("reset %0d: irq is low", traffic_resets);
      errors++;
    end
    case (item.state)
      // the job's last beat has left the s_chan stage, and its first sample waits for the bank
      CUT_QR: begin
        if (chan_taken != item.chan_at || samp_taken != item.samp_at || s_samp_tvalid !== 1'b1 ||
            s_samp_tready !== 1'b0 || m_out_tvalid !== 1'b0) begin
          $error(
              "reset %0d: %0d of %0d s_chan and %0d s_samp beats taken, s_samp tvalid %b tready %b, m_out_tvalid %b, so the job's first sample does not wait for its channel",
              traffic_resets, chan_taken, item.chan_at, samp_taken, s_samp_tvalid, s_samp_tready,
              m_out_tvalid);
          errors++;
        end
        $display("reset %0d: %0d cycles after the last s_chan beat", traffic_resets,
                 cycle - chan_taken_cycle);
      end
      // with ENABLE and CONFIGURED set and no padding, only a full stage refuses a beat
      CUT_CHAN_FULL: begin
        if (chan_taken != item.chan_at || s_chan_tvalid !== 1'b1 || s_chan_tready !== 1'b0) begin
          $error(
              "reset %0d: %0d of %0d s_chan beats taken, s_chan tvalid %b tready %b, so the s_chan stage is not full",
              traffic_resets, chan_taken, item.chan_at, s_chan_tvalid, s_chan_tready);
          errors++;
        end
      end
      CUT_ENABLE_HELD: begin
        if (!edge_cleared || !edge_held[0] || !edge_held[1] ||
            u_chan.accepted != edge_chan_accepted || u_samp.accepted != edge_samp_accepted ||
            s_chan_tready !== 1'b0 || s_samp_tready !== 1'b0) begin
          $error(
              "reset %0d: ENABLE cleared %b with beats taken after it s_chan %b s_samp %b, %0d and %0d beats since, tready %b %b, so no beat waits for ENABLE in each stage",
              traffic_resets, edge_cleared, edge_held[0], edge_held[1],
              u_chan.accepted - edge_chan_accepted, u_samp.accepted - edge_samp_accepted,
              s_chan_tready, s_samp_tready);
          errors++;
        end
      end
      default: ;
    endcase
  endtask

  task automatic reset_in_traffic(input event_t item, input int chan_base, input int samp_base,
                                  input int samp_listed, input int prior_base,
                                  input int prior_phase);
    longint unsigned limit = cycle + TRAFFIC_TIMEOUT;
    int unsigned refused = 0;
    int unsigned chan_checked;
    int unsigned samp_checked;
    while (int'(u_chan.accepted) - chan_base < item.chan_at ||
           int'(u_samp.accepted) - samp_base < item.samp_at ||
           int'(u_prior.accepted) - prior_base < item.prior_at) begin
      @(negedge clk);
      if (cycle > limit) begin
        $fatal(1,
               "line %0d: %0d s_chan, %0d s_samp and %0d s_prior beats taken, reset waits for %0d, %0d and %0d",
               item.line, int'(u_chan.accepted) - chan_base, int'(u_samp.accepted) - samp_base,
               int'(u_prior.accepted) - prior_base, item.chan_at, item.samp_at, item.prior_at);
      end
    end

    // hold m_out until the block is full and refuses s_samp
    if (item.stall > 0) begin
      u_out.hold = 1'b1;
      while (refused < item.stall) begin
        @(negedge clk);
        refused = s_samp_tvalid && !s_samp_tready && m_out_tvalid ? refused + 1 : 0;
        if (cycle > limit) begin
          $fatal(1, "line %0d: s_samp was not refused for %0d cycles behind the held m_out",
                 item.line, item.stall);
        end
      end
    end

    case (item.state)
      CUT_QR: begin
        if (item.delay < 2 || item.delay > int'(QR_INTERVAL)) begin
          $fatal(1, "line %0d: delay %0d is not within 2 to %0d cycles", item.line, item.delay,
                 QR_INTERVAL);
        end
        while (cycle - chan_taken_cycle < longint'(item.delay)) begin
          @(negedge clk);
          if (cycle > limit) $fatal(1, "line %0d: no s_chan beat taken", item.line);
        end
      end
      CUT_CHAN_FULL: begin
        refused = 0;
        while (refused < item.delay) begin
          @(negedge clk);
          refused = s_chan_tvalid && !s_chan_tready ? refused + 1 : 0;
          if (cycle > limit) begin
            $fatal(1, "line %0d: s_chan was not refused for %0d cycles", item.line, item.delay);
          end
        end
      end
      CUT_ENABLE_HELD: repeat (item.delay) @(negedge clk);
      default: ;
    endcase

    traffic_resets++;
    check_traffic_state(item, chan_base, samp_base, samp_listed, prior_base, prior_phase);
    chan_checked = u_chan.accepted;
    samp_checked = u_samp.accepted;
    // the beat offered at the reset goes back to its driver, which must not offer it again while a
    // held access completes
    if (item.kind == "U") begin
      fork
        cut_access(item);
        begin
          @(negedge rst_n);
          if (item.state != 0 &&
              (u_chan.accepted != chan_checked || u_samp.accepted != samp_checked)) begin
            $error("reset %0d: %0d s_chan and %0d s_samp beats taken after the state was checked",
                   traffic_resets, u_chan.accepted - chan_checked, u_samp.accepted - samp_checked);
            errors++;
          end
          #1 u_chan.flush();
          u_samp.flush();
          u_prior.flush();
        end
      join
    end else begin
      pulse_reset();
    end
    u_out.hold = 1'b0;
    u_chan.flush();
    u_samp.flush();
    u_prior.flush();
    u_out.cut();
    early_guard = 1'b0;
    early_samp_guard = 1'b0;
  endtask

  // every access goes through the lock, because the background accesses share the bus
  task automatic apb_access(input event_t item, output logic [APB_DATA_W-1:0] rdata,
                            output logic slverr);
    apb_lock.get(1);
    if (is_commit(item) && item.has_reasons) u_regs.note_commit(item.reasons);
    u_apb.access(item.kind == "W" || item.write, item.addr, item.word, item.strb, rdata, slverr);
    apb_lock.put(1);
  endtask

  // the access completes in the cycle in which s_chan takes the job's first beat, or item.delay
  // cycles before it. A few idle cycles with s_chan_tready high leave the stage empty, so the
  // port takes a beat offered in the next cycle, and the access is started at the same falling
  // edge or item.delay edges ahead.
  task automatic aligned_access(input event_t item, input event_t beat, input int chan_count);
    longint unsigned limit = cycle + TRAFFIC_TIMEOUT;
    int stable = 0;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    if (beat.kind != "C")
      $fatal(1, "line %0d: an aligned access needs an s_chan beat next", item.line);
    while (u_chan.accepted < chan_count) @(negedge clk);
    apb_lock.get(1);
    while (stable < 3) begin
      @(negedge clk);
      stable = s_chan_tready === 1'b1 && s_chan_tvalid !== 1'b1 ? stable + 1 : 0;
      if (cycle > limit) $fatal(1, "line %0d: s_chan_tready stayed low", item.line);
    end
    if (is_commit(item) && item.has_reasons) u_regs.note_commit(item.reasons);
    fork
      begin
        repeat (item.delay) @(negedge clk);
        u_chan.push(beat.data[CHAN_DATA_W-1:0], beat.user, beat.last, 1'b1);
      end
      u_apb.access(item.write, item.addr, item.word, item.strb, rdata, slverr);
    join
    apb_lock.put(1);
    if (item.delay != 0) @(negedge clk);
    if (u_chan.accepted != chan_count + 1 ||
        chan_taken_cycle != apb_done_cycle + longint'(item.delay)) begin
      $error("line %0d: the access completed in cycle %0d, the job's first s_chan beat %s",
             item.line, apb_done_cycle,
             u_chan.accepted != chan_count + 1 ? "was not taken" : $sformatf
             ("was taken in cycle %0d", chan_taken_cycle));
      errors++;
    end
    $display("line %0d: %s 0x%03h completed in cycle %0d, the s_chan beat of line %0d in cycle %0d",
             item.line, item.write ? "write" : "read", item.addr, apb_done_cycle, beat.line,
             chan_taken_cycle);
    if (slverr !== item.result[0]) begin
      $error("line %0d: aligned access to 0x%03h: pslverr %b", item.line, item.addr, slverr);
      errors++;
    end
  endtask

  // rst_n falls in the setup or the access phase. A held access waits through the reset, and a
  // dropped one is taken off the bus at the next falling edge, as by a requester on this reset.
  task automatic cut_reset(input event_t item);
    if (item.cut_phase == 1) begin
      @(negedge clk);
      if (!item.hold) u_apb.enable();
    end
    #1 rst_n = 1'b0;
    out_active = 1'b1;
    #1 check_reset_outputs("as reset is asserted in an access");
    @(negedge clk);
    if (!item.hold) u_apb.idle();
    repeat (RESET_CYCLES - 1) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic reset_access(input event_t item);
    apb_lock.get(1);
    cut_access(item);
    apb_lock.put(1);
  endtask

  task automatic cut_access(input event_t item);
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    if (is_commit(item) && item.has_reasons) u_regs.note_commit(item.reasons);
    if (item.hold) begin
      fork
        u_apb.access(item.write, item.addr, item.word, item.strb, rdata, slverr);
        cut_reset(item);
      join
      $display("line %0d: access held through reset completed %0d cycles after rst_n rose",
               item.line, apb_done_cycle - release_cycle + 1);
      if (apb_done_cycle > release_cycle + release_limit) begin
        $error("line %0d: held access completed %0d cycles after rst_n rose, limit %0d", item.line,
               apb_done_cycle - release_cycle + 1, release_limit);
        errors++;
      end
      if (slverr !== item.result[0] || (!item.write && rdata !== item.word)) begin
        $error("line %0d: held %s 0x%03h: expected %08h pslverr %0d, got %08h pslverr %b",
               item.line, item.write ? "write" : "read", item.addr, item.word, item.result, rdata,
               slverr);
        errors++;
      end
    end else begin
      u_apb.setup(item.write, item.addr, item.word, item.strb);
      cut_reset(item);
    end
  endtask

  // the access completes in the cycle after the one in which m_out takes beat chan_at, which
  // m_out holds back until the access starts
  task automatic end_access(input event_t item, input int chan_count, input int samp_count);
    longint unsigned limit = cycle + TRAFFIC_TIMEOUT;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    if (u_out.received > item.chan_at) begin
      $fatal(1, "line %0d: m_out beat %0d has left before its access", item.line, item.chan_at);
    end
    u_out.stop_at = item.chan_at;
    wait_streams(chan_count, samp_count, prior_listed);
    apb_lock.get(1);
    while (!(int'(u_out.received) == item.chan_at && m_out_tvalid === 1'b1)) begin
      @(negedge clk);
      if (cycle > limit) $fatal(1, "line %0d: m_out beat %0d never came", item.line, item.chan_at);
    end
    u_out.release_once = 1'b1;
    @(negedge clk);
    u_apb.access(item.write, item.addr, item.word, item.strb, rdata, slverr);
    apb_lock.put(1);
    $display("line %0d: %s 0x%03h completed in cycle %0d, m_out beat %0d left in cycle %0d",
             item.line, item.write ? "write" : "read", item.addr, apb_done_cycle, item.chan_at,
             out_taken_cycle);
    if (int'(u_out.received) != item.chan_at + 1 || out_taken_cycle + 1 != apb_done_cycle) begin
      $error("line %0d: the access did not complete in the cycle after m_out beat %0d", item.line,
             item.chan_at);
      errors++;
    end
    if (slverr !== item.result[0] || (!item.write && rdata !== item.word)) begin
      $error("line %0d: %s 0x%03h at the job end: expected %08h pslverr %0d, got %08h pslverr %b",
             item.line, item.write ? "write" : "read", item.addr, item.word, item.result, rdata,
             slverr);
      errors++;
    end
  endtask

  // the first two beats of a job wait in the full s_chan stage for bank result. STATUS is read
  // back to back until the bank has left READ. If s_chan_tready rises in cycle r, the bank must
  // be FREE in cycle r-1 alone, so no read before it shows FREE and every read from r on shows
  // FILL. Reads come every two cycles, so each check sees either the FREE cycle or the
  // cycles on both sides of it, and the end of the test requires both kinds.
  task automatic release_check(input event_t item, input int chan_count);
    longint unsigned limit = cycle + TRAFFIC_TIMEOUT;
    longint unsigned read_at[$];
    int state_of[$];
    int after = 0;
    bit busy = 1'b0;
    longint unsigned rise_at = 0;
    bit free_seen = 1'b0;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    while (u_chan.accepted < chan_count) @(negedge clk);
    apb_lock.get(1);
    repeat (item.timeout) @(negedge clk);
    samples.delete();
    recording = 1'b1;
    while (after < 3) begin
      u_apb.access(1'b0, 12'h00C, '0, '0, rdata, slverr);
      read_at.push_back(apb_done_cycle);
      state_of.push_back(int'(rdata[2+2*item.result+:2]));
      if (state_of[$] >= BANK_READY) busy = 1'b1;
      else if (busy || after > 0) after++;
      if (cycle > limit) $fatal(1, "line %0d: bank %0d never left READ", item.line, item.result);
    end
    recording = 1'b0;
    apb_lock.put(1);
    release_checks++;
    foreach (samples[n]) begin
      if (samples[n].chan_taken) break;
      if (samples[n].chan_ready) begin
        rise_at = samples[n].cycle;
        break;
      end
    end
    if (state_of[0] == BANK_FREE || samples[0].chan_ready || rise_at == 0) begin
      $error(
          "line %0d: bank %0d state %0d at the first read, s_chan_tready %b then and rose in cycle %0d",
          item.line, item.result, state_of[0], samples[0].chan_ready, rise_at);
      errors++;
      return;
    end
    foreach (read_at[n]) begin
      bit ahead = read_at[n] + 1 < rise_at;
      int want = read_at[n] + 1 == rise_at ? BANK_FREE : BANK_FILL;
      if (read_at[n] + 1 == rise_at) free_seen = 1'b1;
      if (ahead ? state_of[n] == BANK_FREE : state_of[n] != want) begin
        $error("line %0d: bank %0d state %0d in cycle %0d, s_chan_tready rose in cycle %0d",
               item.line, item.result, state_of[n], read_at[n], rise_at);
        errors++;
      end
    end
    release_gaps[free_seen]++;
    $display("line %0d: s_chan_tready rose in cycle %0d, bank %0d FREE %s", item.line, rise_at,
             item.result, free_seen ? "read in the cycle before" : "between two reads");
  endtask

  function automatic int sample_at(input longint unsigned at);
    foreach (samples[n]) if (samples[n].cycle == at) return n;
    return -1;
  endfunction

  // the access that sets or clears ENABLE completes in cycle c, and the next chan_at s_chan and
  // samp_at s_samp beats are offered from the cycle after it. Cleared, a port takes the beat
  // offered first in cycle c+1 and no other, with tready low from c+2. Set, a port with a beat
  // waiting takes it in cycle c+2 and not before.
  task automatic enable_edge(input event_t item, input int index, input int chan_count,
                             input int samp_count);
    int chan_left = item.chan_at;
    int samp_left = item.samp_at;
    bit offered[2];
    bit ready;
    bit taken;
    longint unsigned done_at;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    // beats that wait for ENABLE are not waited for
    if (!item.word[0]) wait_streams(chan_count, samp_count, prior_listed);
    apb_lock.get(1);
    repeat (4) @(negedge clk);
    if ((item.chan_at > 0 && (u_chan.beats.size() != 0 || s_chan_tvalid)) ||
        (item.samp_at > 0 && (u_samp.beats.size() != 0 || s_samp_tvalid))) begin
      $fatal(1, "line %0d: a stream still offers a beat", item.line);
    end
    offered = '{item.chan_at > 0 || s_chan_tvalid, item.samp_at > 0 || s_samp_tvalid};
    samples.delete();
    recording = 1'b1;
    fork
      u_apb.access(1'b1, 12'h008, item.word, 4'hF, rdata, slverr);
      begin
        @(negedge clk);
        for (int n = index + 1; n < events.size() && (chan_left > 0 || samp_left > 0); n++) begin
          if (events[n].kind == "C" && chan_left > 0) begin
            u_chan.push(events[n].data[CHAN_DATA_W-1:0], events[n].user, events[n].last, 1'b1);
            pushed_early[n] = 1'b1;
            chan_left--;
          end else if (events[n].kind == "S" && samp_left > 0) begin
            u_samp.push(events[n].data, events[n].user[SAMP_USER_W-1:0], events[n].last, 1'b1);
            pushed_early[n] = 1'b1;
            samp_left--;
          end
        end
      end
    join
    done_at = apb_done_cycle;
    repeat (20) @(negedge clk);
    recording = 1'b0;
    apb_lock.put(1);
    $display("line %0d: CTRL %0d written in cycle %0d", item.line, item.word, done_at);
    for (longint unsigned at = done_at - 1; at <= done_at + 18; at++) begin
      int n = sample_at(at);
      if (n < 0) $fatal(1, "line %0d: cycle %0d not recorded", item.line, at);
      for (int port = 0; port < 2; port++) begin
        string name = port == 0 ? "s_chan" : "s_samp";
        bit want_ready;
        bit want_taken;
        ready = port == 0 ? samples[n].chan_ready : samples[n].samp_ready;
        taken = port == 0 ? samples[n].chan_taken : samples[n].samp_taken;
        if (at == done_at + 1) edge_held[port] = taken;
        if (item.word[0]) begin
          want_ready = at >= done_at + 2 ? ready : 1'b0;
          want_taken = offered[port] && at == done_at + 2;
          if (offered[port] && at == done_at + 2) want_ready = 1'b1;
          if (at > done_at + 2) want_taken = taken;
        end else begin
          want_ready = at <= done_at + 1 ? ready : 1'b0;
          if (offered[port] && at == done_at + 1) want_ready = 1'b1;
          want_taken = offered[port] && at == done_at + 1;
          if (at < done_at + 1) want_taken = taken;
        end
        if (ready !== want_ready || taken !== want_taken) begin
          $error(
              "line %0d: %s in cycle %0d (CTRL written in %0d): tready %b taken %b, expected %b %b",
              item.line, name, at, done_at, ready, taken, want_ready, want_taken);
          errors++;
        end
      end
    end
    edge_cleared = !item.word[0];
    edge_chan_accepted = u_chan.accepted;
    edge_samp_accepted = u_samp.accepted;
  endtask

  // the access ahead cleared ENABLE, so each port may take one more beat and both tready
  // signals must be low from the third edge on, after which CTRL is written again
  task automatic pause_inputs(input event_t item);
    int unsigned chan_before = u_chan.accepted;
    int unsigned samp_before = u_samp.accepted;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    for (int n = 0; n < item.timeout; n++) begin
      @(posedge clk);
      if (n >= 2 && (s_chan_tready !== 1'b0 || s_samp_tready !== 1'b0)) begin
        $error("line %0d: %0d cycles after ENABLE was cleared, s_chan_tready %b s_samp_tready %b",
               item.line, n + 1, s_chan_tready, s_samp_tready);
        errors++;
        break;
      end
    end
    @(negedge clk);
    if (u_chan.accepted - chan_before > 1 || u_samp.accepted - samp_before > 1) begin
      $error("line %0d: %0d s_chan and %0d s_samp beats taken while ENABLE was 0", item.line,
             u_chan.accepted - chan_before, u_samp.accepted - samp_before);
      errors++;
    end
    u_apb.access(1'b1, 12'h008, item.word, 4'hF, rdata, slverr);
    if (slverr !== 1'b0) begin
      $error("line %0d: write of CTRL answered with pslverr", item.line);
      errors++;
    end
  endtask

  task automatic run_events();
    int chan_count = 0;
    int samp_count = 0;
    int chan_base = 0;
    int samp_base = 0;
    int prior_base = 0;
    int early_index;
    int early_samp_index;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;

    offer_early(0, early_index);
    early_samp_index = -1;
    for (int n = 0; n < events.size(); n++) begin
      event_t item = events[n];
      case (item.kind)
        "C": begin
          if (n == early_index) early_guard = 1'b0;
          else if (!pushed_early.exists(n))
            u_chan.push(item.data[CHAN_DATA_W-1:0], item.user, item.last);
          chan_count++;
        end
        "S": begin
          if (n == early_samp_index) early_samp_guard = 1'b0;
          else if (!pushed_early.exists(n))
            u_samp.push(item.data, item.user[SAMP_USER_W-1:0], item.last);
          samp_count++;
        end
        "B": begin
          u_prior.push(item.prior, item.user[7:0], item.last);
          prior_listed++;
        end
        "E": pause_inputs(item);
        "L": end_access(item, chan_count, samp_count);
        "F": release_check(item, chan_count);
        "G": enable_edge(item, n, chan_count, samp_count);
        "Y", "U": begin
          apb_lock.get(1);
          reset_in_traffic(item, chan_base, samp_base, samp_count - samp_base, prior_base,
                           prior_listed - prior_base);
          apb_lock.put(1);
          chan_count = int'(u_chan.accepted);
          samp_count = int'(u_samp.accepted);
          prior_listed = int'(u_prior.accepted);
          chan_base  = chan_count;
          samp_base  = samp_count;
          prior_base = prior_listed;
          offer_early(n + 1, early_index);
          offer_early_samp(n + 1, early_samp_index);
        end
        "A", "N": begin
          if (n + 1 >= events.size()) $fatal(1, "line %0d: no s_chan beat follows", item.line);
          aligned_access(item, events[n+1], chan_count);
          n++;
          chan_count++;
        end
        default: begin
          // accesses listed with P and V wait for the earlier s_chan beats only
          if (item.kind inside {"W", "R"} && item.hold) wait_streams(chan_count, 0, 0);
          else wait_streams(chan_count, samp_count, prior_listed);
          case (item.kind)
            "W", "R": begin
              apb_access(item, rdata, slverr);
              if (item.kind == "R" && item.hold) begin
                if (slverr !== item.result[0]) begin
                  $error("line %0d: read 0x%03h: pslverr %b", item.line, item.addr, slverr);
                  errors++;
                end
              end else if (slverr !== item.result[0] || (item.kind == "R" && rdata !== item.word)) begin
                $error("line %0d: %s 0x%03h: expected %s%08h pslverr %0d, got %08h pslverr %b",
                       item.line, item.kind == "W" ? "write" : "read", item.addr,
                       item.kind == "W" ? "data " : "prdata ", item.word, item.result, rdata,
                       slverr);
                errors++;
              end
            end
            "Q": begin
              repeat (2) @(negedge clk);
              if (irq !== item.result[0]) begin
                $error("line %0d: irq expected %0d, got %b", item.line, item.result, irq);
                errors++;
              end
            end
            "D": drain(item);
            "X": begin
              apb_lock.get(1);
              pulse_reset();
              apb_lock.put(1);
              offer_early(n + 1, early_index);
              offer_early_samp(n + 1, early_samp_index);
            end
            "Z": begin
              reset_access(item);
              offer_early(n + 1, early_index);
              offer_early_samp(n + 1, early_samp_index);
            end
            default: $fatal(1, "line %0d: unknown event", item.line);
          endcase
        end
      endcase
    end
    wait_streams(chan_count, samp_count, prior_listed);
  endtask

  localparam logic [11:0] REGISTERS[15] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h040,
      12'h044,
      12'h048,
      12'h04C
  };
  localparam logic [11:0] READ_ONLY[8] = '{
      12'h000,
      12'h004,
      12'h00C,
      12'h018,
      12'h01C,
      12'h040,
      12'h044,
      12'h048
  };

  localparam logic [11:0] MASKED[3] = '{12'h008, 12'h010, 12'h014};

  // random accesses in the idle cycles of the bus, checked by the register checker. Errors go
  // to unmapped and misaligned addresses with data that would disable, commit, clear or pop if
  // decoded. Writes that must change nothing go to the read-only registers and, without the
  // strobes of the bytes they would change, to CTRL, IRQ_STATUS, IRQ_ENABLE and the shadow set.
  // A pop is issued only while the checker knows the head entry.
  task automatic background_apb();
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit write;
    forever begin
      @(negedge clk);
      if (bg_pct == 0 || !rst_n || released_cycles < 2) continue;
      if ($urandom_range(99) >= bg_pct) continue;
      if (!apb_lock.try_get(1)) continue;
      data  = $urandom_range(1) ? 32'h0000_0003 : $urandom;
      strb  = $urandom_range(1) ? 4'hF : 4'($urandom);
      write = 1'b0;
      if ($urandom_range(99) < bg_error_pct) begin
        write = 1'($urandom);
        case ($urandom_range(
            2
        ))
          0: addr = REGISTERS[$urandom_range(14)] | 12'($urandom_range(3, 1));
          1: addr = 12'h038 + 12'(4 * $urandom_range(1));
          default: addr = 12'h050 + 12'(4 * $urandom_range(1003));
        endcase
      end else if (bg_pop && u_regs.fifo_head_known() && $urandom_range(3) == 0) begin
        addr  = 12'h04C;
        write = 1'b1;
      end else if ($urandom_range(9) == 0) begin
        addr  = READ_ONLY[$urandom_range(7)];
        write = 1'b1;
        data  = $urandom;
      end else if ($urandom_range(9) == 0) begin
        // byte 0 not strobed, which holds every bit of these registers
        addr  = MASKED[$urandom_range(2)];
        write = 1'b1;
        data  = $urandom_range(1) ? 32'h0000_007F : 32'h0000_0000;
        strb  = 4'($urandom) & 4'hE;
      end else if ($urandom_range(9) == 0) begin
        addr  = 12'h020 + 12'(4 * $urandom_range(2));
        write = 1'b1;
        data  = $urandom;
        strb  = 4'h0;
      end else begin
        addr = REGISTERS[$urandom_range(14)];
      end
      u_apb.access(write, addr, data, strb, rdata, slverr);
      apb_lock.put(1);
    end
  endtask

  // pops what the background left in the statistics FIFO, each read checked by the checker
  task automatic sweep_stats();
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    bg_pct = 0;
    apb_lock.get(1);
    for (int n = 0; n <= 8; n++) begin
      u_apb.access(1'b0, 12'h040, '0, '0, rdata, slverr);
      if (!rdata[8]) break;
      u_apb.access(1'b0, 12'h044, '0, '0, rdata, slverr);
      u_apb.access(1'b0, 12'h048, '0, '0, rdata, slverr);
      u_apb.access(1'b1, 12'h04C, '0, 4'($urandom), rdata, slverr);
    end
    apb_lock.put(1);
    u_regs.final_check();
  endtask

  // from the end of the first s_chan group to the end of the last one
  task automatic report_chan_measures();
    int groups = chan_group_cycle.size();
    longint unsigned stalls;
    if (groups < 2) begin
      $display("MEASURE chan skipped: %0d groups", groups);
      if (chan_stall_free) begin
        $error("too few s_chan groups to measure");
        errors++;
      end
      return;
    end
    stalls = chan_stalls_before[groups-1] - chan_stalls_before[0];
    $display("MEASURE chan_group_interval_cycles=%0.2f",
             real'(chan_group_cycle[groups-1] - chan_group_cycle[0]) / real'(groups - 1));
    $display("MEASURE chan_stall_steady_cycles=%0d", stalls);
    if (chan_stall_free && stalls != 0) begin
      $error("s_chan refused beats in %0d cycles between the first and the last group end", stalls);
      errors++;
    end
  endtask

  // steady state starts after the first eighth of the vectors
  task automatic report_measures();
    int total = samp_accept_cycle.size();
    int first = total / 8;
    int gap_count[int];
    string histogram = "";
    int gap_max = 0;
    longint unsigned latency_max = 0;
    int latency_max_at = 0;
    longint unsigned latency_max_in = 0;
    int latency_over = 0;
    longint unsigned job_latency_max = 0;
    string job_latencies = "";
    real latency_sum = 0.0;
    real interval;
    real resolution;
    if (total < 16) begin
      $display("MEASURE skipped: %0d vectors", total);
      if (latency_limit != 0 || interval_limit != 0.0) begin
        $error("too few vectors to measure against the limits");
        errors++;
      end
      return;
    end
    interval = real'(samp_accept_cycle[total-1] - samp_accept_cycle[first]) /
        real'(total - 1 - first);
    for (int n = first + 1; n < total; n++) begin
      int gap = int'(samp_accept_cycle[n] - samp_accept_cycle[n-1]);
      if (gap > gap_max) gap_max = gap;
      if (gap_count.exists(gap)) gap_count[gap]++;
      else gap_count[gap] = 1;
    end
    foreach (gap_count[gap]) histogram = {histogram, $sformatf(" %0d:%0d", gap, gap_count[gap])};
    // a window that starts and ends on arbitrary acceptances is off by up to one gap, which
    // shows as a tiny excess where acceptances alternate between short and long gaps
    resolution = real'(gap_max) / real'(total - 1 - first);
    $display("MEASURE issue_interval_cycles=%0.3f", interval);
    $display("MEASURE issue_interval_resolution_cycles=%0.3f", resolution);
    if (interval_limit != 0.0 && interval > interval_limit + resolution) begin
      $error("issue interval of %0.3f cycles exceeds the limit of %0.2f by more than %0.3f",
             interval, interval_limit, resolution);
      errors++;
    end
    $display("MEASURE issue_gap_max_cycles=%0d", gap_max);
    $display("MEASURE issue_gap_histogram=%s", histogram.substr(1, histogram.len() - 1));
    $display("MEASURE samp_stall_steady_cycles=%0d",
             samp_stalls_before[total-1] - samp_stalls_before[first]);
    if (stall_free && samp_stalls_before[total-1] != samp_stalls_before[first]) begin
      $error("s_samp stalled in steady state");
      errors++;
      report_refused("s_samp", samp_accept_cycle, samp_stalls_before, first);
    end
    $display("MEASURE samp_stall_startup_cycles=%0d", samp_stalls_before[first]);
    if (prior_accept_cycle.size() != 0) report_prior_stalls();
    if (u_out.offer_cycle.size() != total) begin
      $display("MEASURE latency skipped: %0d vectors, %0d output beats", total,
               u_out.offer_cycle.size());
      if (latency_limit != 0) begin
        $error("latency not measured against its limit");
        errors++;
      end
      return;
    end
    // a vector of a prior job is complete when the later of its two beats is taken
    if (prior_accept_cycle.size() != 0 && prior_accept_cycle.size() != total) begin
      $display("MEASURE latency skipped: %0d vectors, %0d s_prior beats", total,
               prior_accept_cycle.size());
      if (latency_limit != 0) begin
        $error("latency not measured against its limit, s_prior beats and vectors do not pair");
        errors++;
      end
      return;
    end
    for (int n = 0; n < total; n++) begin
      longint unsigned last_in = samp_accept_cycle[n];
      longint unsigned latency;
      if (prior_accept_cycle.size() != 0 && prior_accept_cycle[n] > last_in) begin
        last_in = prior_accept_cycle[n];
      end
      latency = u_out.offer_cycle[n] - last_in;
      if (latency > latency_max) begin
        latency_max = latency;
        latency_max_at = n;
        latency_max_in = last_in;
      end
      if (latency > job_latency_max) job_latency_max = latency;
      if (latency_limit != 0 && latency > latency_limit) latency_over++;
      if (samp_accept_last[n] || n == total - 1) begin
        job_latencies   = {job_latencies, $sformatf(" %0d", job_latency_max)};
        job_latency_max = 0;
      end
      latency_sum += real'(latency);
    end
    $display("MEASURE latency_k16_cycles=%0d", latency_max);
    $display("MEASURE latency_max_vector=%0d taken in cycle %0d, offered on m_out in cycle %0d",
             latency_max_at, latency_max_in, u_out.offer_cycle[latency_max_at]);
    $display("MEASURE latency_job_max_cycles=%s", job_latencies.substr(1, job_latencies.len() - 1));
    if (latency_limit != 0 && latency_max > latency_limit) begin
      $display("MEASURE latency_over_limit_vectors=%0d", latency_over);
      $error("latency of %0d cycles exceeds the limit of %0d", latency_max, latency_limit);
      errors++;
    end
    $display("MEASURE latency_k16_mean_cycles=%0.1f", latency_sum / real'(total));
  endtask

  // the first beats of the steady state that were refused before they were taken
  function automatic void report_refused(input string name, input longint unsigned taken_at[$],
                                         input longint unsigned stalls_before[$], input int first);
    int shown = 0;
    for (int n = first + 1; n < taken_at.size() && shown < 8; n++) begin
      if (stalls_before[n] != stalls_before[n-1]) begin
        $display("%s beat %0d taken in cycle %0d after %0d refused cycles, beat %0d in cycle %0d",
                 name, n, taken_at[n], stalls_before[n] - stalls_before[n-1], n - 1,
                 taken_at[n-1]);
        shown++;
      end
    end
  endfunction

  // an RE of a prior job is taken with the later of its s_samp and s_prior beats
  task automatic report_re_interval(input int first);
    int total = prior_accept_cycle.size();
    longint unsigned taken[$];
    int gap_max = 0;
    real interval;
    real resolution;
    for (int n = 0; n < total; n++) begin
      longint unsigned last_in = samp_accept_cycle[n];
      if (prior_accept_cycle[n] > last_in) last_in = prior_accept_cycle[n];
      taken.push_back(last_in);
    end
    for (int n = first + 1; n < total; n++) begin
      int gap = int'(taken[n] - taken[n-1]);
      if (gap > gap_max) gap_max = gap;
    end
    interval   = real'(taken[total-1] - taken[first]) / real'(total - 1 - first);
    resolution = real'(gap_max) / real'(total - 1 - first);
    $display("MEASURE prior_re_interval_cycles=%0.3f", interval);
    if (interval_limit != 0.0 && interval > interval_limit + resolution) begin
      $error("prior RE interval of %0.3f cycles exceeds the limit of %0.2f by more than %0.3f",
             interval, interval_limit, resolution);
      errors++;
    end
  endtask

  // s_prior over the vectors of the steady state, in the same share as s_samp
  task automatic report_prior_stalls();
    int total = prior_accept_cycle.size();
    int first = total / 8;
    longint unsigned stalls;
    if (total < 16) begin
      $display("MEASURE prior skipped: %0d beats", total);
      if (stall_free) begin
        $error("too few s_prior beats to measure");
        errors++;
      end
      return;
    end
    stalls = prior_stalls_before[total-1] - prior_stalls_before[first];
    $display("MEASURE prior_stall_steady_cycles=%0d", stalls);
    $display("MEASURE prior_stall_startup_cycles=%0d", prior_stalls_before[first]);
    // cycles by which an RE's s_prior beat was taken ahead of its s_samp beat, negative behind
    if (samp_accept_cycle.size() == total) begin
      longint lead_min = longint'(samp_accept_cycle[first]) - longint'(prior_accept_cycle[first]);
      longint lead_max = lead_min;
      for (int n = first + 1; n < total; n++) begin
        longint lead = longint'(samp_accept_cycle[n]) - longint'(prior_accept_cycle[n]);
        if (lead < lead_min) lead_min = lead;
        if (lead > lead_max) lead_max = lead;
      end
      $display("MEASURE prior_lead_first_cycles=%0d",
               longint'(samp_accept_cycle[0]) - longint'(prior_accept_cycle[0]));
      $display("MEASURE prior_lead_steady_cycles=%0d..%0d", lead_min, lead_max);
      report_re_interval(first);
    end
    if (stall_free && stalls != 0) begin
      $error("s_prior stalled in steady state");
      errors++;
      report_refused("s_prior", prior_accept_cycle, prior_stalls_before, first);
    end
  endtask

  initial begin
    rst_n = 1'b1;
    out_active = 1'b0;
    early_guard = 1'b0;
    early_samp_guard = 1'b0;
    out_quiet = 1'b0;
    irq_quiet = 1'b0;
    chan_group_end_cycle = 0;
    traffic_resets = 0;
    errors = 0;
    if (!$value$plusargs("test_dir=%s", test_dir)) $fatal(1, "+test_dir is missing");
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "+case is missing");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_limit));
    measure = $test$plusargs("measure");
    void'($value$plusargs("latency_limit=%d", latency_limit));
    void'($value$plusargs("interval_limit=%f", interval_limit));
    void'($value$plusargs("change_min=%d", change_min));
    stall_free  = $test$plusargs("stall_free");
    samp_after_chan = $test$plusargs("samp_after_chan");
    chan_stall_free = $test$plusargs("chan_stall_free");
    void'($value$plusargs("case_layers_max=%d", case_layers_max));
    if (case_layers_max > LAYERS_MAX) $fatal(1, "+case_layers_max above LAYERS_MAX");
    samp_rate   = $test$plusargs("samp_rate");
    prior_noise = $test$plusargs("prior_noise");
    if (prior_noise && PRIOR_INPUT) $fatal(1, "+prior_noise is for a build without PRIOR_INPUT");
    ready_check = 1'b1;
    void'($value$plusargs("ready_check=%d", ready_check));
    void'($value$plusargs("bg_pct=%d", bg_pct));
    void'($value$plusargs("bg_error_pct=%d", bg_error_pct));
    void'($value$plusargs("release_limit=%d", release_limit));
    bg_pop = $test$plusargs("bg_pop");
    reg_check = $test$plusargs("reg_check");
    if (bg_pct != 0 && !reg_check) $fatal(1, "+bg_pct needs +reg_check");
    if (!ready_check) $display("ready check off");
    load_files();

    // a random start can hold the synchronized reset low from time zero, so the units see no
    // reset edge and keep their start state until the first clock edge resets them
    $assertoff;
    fork
      begin
        @(posedge clk);
        #1 $asserton;
      end
    join_none

    pulse_reset();
    fork
      background_apb();
    join_none
    run_events();

    while (u_out.received < u_out.expected.size()) begin
      @(negedge clk);
      if (cycle - last_progress > longint'(END_TIMEOUT)) begin
        $fatal(1, "end of stimulus: %0d of %0d m_out beats arrived", u_out.received,
               u_out.expected.size());
      end
    end
    repeat (200) @(negedge clk);
    if (reg_check && bg_pop) sweep_stats();

    if (measure) begin
      report_chan_measures();
      report_measures();
    end
    if (change_min != 0) report_job_changes();
    if (samp_after_chan) report_samp_after_chan();
    if (release_checks > 0) begin
      $display(
          "bank release: the FREE cycle fell between two reads %0d times and on a read %0d times",
          release_gaps[0], release_gaps[1]);
      if (release_gaps[0] == 0 || release_gaps[1] == 0) begin
        $error(
            "bank release: the reads met the rise at one offset only, which cannot tell a cycle early or late");
        errors++;
      end
    end
    u_regs.report();
    errors += u_regs.errors;
    if (ready_changes > 0)
      $display("s_chan_tready or s_samp_tready changed between edges %0d times", ready_changes);
    errors += u_out.errors;
    if (u_out.received != u_out.expected.size()) begin
      $error("%0d m_out beats arrived, %0d expected", u_out.received, u_out.expected.size());
      errors++;
    end
    $display(
        "case %s: %0d s_chan beats, %0d s_samp beats, %0d s_prior beats, %0d apb transfers, %0d m_out beats, %0d cycles",
        case_name, u_chan.accepted, u_samp.accepted, u_prior.accepted, u_apb.transfers,
        u_out.received, cycle);
    if (prior_noise) begin
      $display("s_prior_tvalid high in %0d cycles, s_prior_tready not low in %0d of them",
               noise_cycles, noise_taken);
      if (noise_cycles == 0 || noise_taken != 0) begin
        $error("+prior_noise: s_prior_tvalid high in %0d cycles, s_prior_tready not low in %0d",
               noise_cycles, noise_taken);
        errors++;
      end
    end
    if (traffic_resets != 0) begin
      $display("%0d resets in traffic, %0d expected m_out beats of the jobs they cut never left",
               traffic_resets, u_out.cut_beats);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
