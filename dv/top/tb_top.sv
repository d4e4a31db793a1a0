module tb_top #(
    parameter int unsigned NUM_LANES = 2,
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter bit QAM256 = 1'b1,
    parameter int unsigned KMAX = 32,
    parameter int unsigned LLR_W = 8,
    parameter int unsigned GROUPS_PER_BANK = 1024
);

  import anp_pkg::*;

  localparam int OUT_DATA_W = SOFT_OUTPUT ? NUM_BITS * LLR_W + NUM_BITS : NUM_BITS;
  localparam int RESET_CYCLES = 8;
  localparam longint unsigned DRAIN_TIMEOUT = 5000;
  localparam int END_TIMEOUT = 20000;
  localparam longint unsigned TRAFFIC_TIMEOUT = 20000;
  localparam int CHAN_GROUP_BEATS = 32;
  localparam longint unsigned QR_INTERVAL = 32;

  typedef struct {
    byte kind;
    int line;
    logic [SAMP_DATA_W-1:0] data;
    logic [CHAN_USER_W-1:0] user;
    logic last;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] word;
    logic [3:0] strb;
    int result;
    int timeout;
    int chan_at;
    int samp_at;
    int stall;
    int irq_high;
  } event_t;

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

  longint unsigned samp_accept_cycle[$];
  longint unsigned samp_stalls_before[$];
  longint unsigned samp_stall_cycles;

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // dut
  anp_top #(
      .NUM_LANES(NUM_LANES),
      .SOFT_OUTPUT(SOFT_OUTPUT),
      .QAM256(QAM256),
      .KMAX(KMAX),
      .LLR_W(LLR_W),
      .GROUPS_PER_BANK(GROUPS_PER_BANK)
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

  tb_top_stream_driver #(
      .DATA_W    (SAMP_DATA_W),
      .USER_W    (SAMP_USER_W),
      .PERIOD_ARG("samp_period=%d")
  ) u_samp (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_samp_tdata),
      .tuser(s_samp_tuser),
      .tlast(s_samp_tlast),
      .tvalid(s_samp_tvalid),
      .tready(s_samp_tready)
  );

  tb_top_out_checker #(
      .DATA_W(OUT_DATA_W),
      .USER_W(OUT_USER_W),
      .LLR_W(LLR_W),
      .SOFT_OUTPUT(SOFT_OUTPUT)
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

  // watchdogs, reset outputs and probes
  initial begin
    cycle = 0;
    last_progress = 0;
    released_cycles = 32'hFFFF_FFFF;
    samp_stall_cycles = 0;
    forever begin
      @(posedge clk);
      cycle++;

      if ((s_chan_tvalid && s_chan_tready) || (s_samp_tvalid && s_samp_tready) ||
          (m_out_tvalid && m_out_tready) || (psel && penable && pready)) begin
        last_progress = cycle;
      end
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", max_cycles);
      if (cycle - last_progress > stall_limit) begin
        $fatal(
            1, "watchdog: no transfer for %0d cycles (s_chan %0d, s_samp %0d, m_out %0d of %0d)",
            stall_limit, u_chan.accepted, u_samp.accepted, u_out.received, u_out.expected.size());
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

      if (s_chan_tvalid && s_chan_tready) chan_taken_cycle = cycle;
      if (psel && penable && pready) apb_done_cycle = cycle;

      // the s_samp stage takes at most one beat every 2 cycles
      if (rst_n && s_samp_tvalid && s_samp_tready) begin
        if (samp_rate && samp_taken_cycle != 0 && cycle - samp_taken_cycle < 2) begin
          $error("s_samp beats taken in cycles %0d and %0d", samp_taken_cycle, cycle);
          errors++;
        end
        samp_taken_cycle = cycle;
      end

      if (rst_n && s_samp_tvalid) begin
        if (s_samp_tready) begin
          samp_accept_cycle.push_back(cycle);
          samp_stalls_before.push_back(samp_stall_cycles);
        end else begin
          samp_stall_cycles++;
        end
      end
    end
  end

  // ready outputs move only in the time step of a rising edge
  bit ready_check;
  time edge_time;
  int unsigned ready_changes;

  always @(posedge clk) edge_time = $time;

  function automatic string inputs_changed_now();
    string names = "";
    if (u_chan.changed_at == $time) names = {names, " s_chan"};
    if (u_samp.changed_at == $time) names = {names, " s_samp"};
    if (u_out.changed_at == $time) names = {names, " m_out_tready"};
    if (u_apb.changed_at == $time) names = {names, " apb"};
    return names == "" ? " none" : names;
  endfunction

  // the drivers change every input one or more time units after the edge, and a fall of rst_n
  // clears the ready flops asynchronously, which is the only change allowed between edges
  always @(s_chan_tready or s_samp_tready) begin
    if (ready_check && rst_n && $time != edge_time) begin
      ready_changes++;
      errors++;
      if (ready_changes <= 8) begin
        $error("%s changed %0t after the edge of cycle %0d, inputs changed then:%s (%s)",
               $sformatf("s_chan_tready %b s_samp_tready %b", s_chan_tready, s_samp_tready),
               $time - edge_time, cycle, inputs_changed_now(),
               $sformatf("s_chan tvalid %b tuser %07h, s_samp tvalid %b tuser %02h", s_chan_tvalid,
                         s_chan_tuser, s_samp_tvalid, s_samp_tuser));
      end
    end
  end

  // stimulus and expected files
  task automatic load_files();
    string path;
    string line;
    string name;
    int fd;
    int line_number = 0;
    int count;
    int build[6];
    event_t item;
    logic [OUT_DATA_W-1:0] out_data;
    logic [OUT_USER_W-1:0] out_user;
    logic out_last;
    logic [7:0] kind;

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
          if (count != 8 || name != case_name) begin
            $fatal(1, "%s:%0d: header not understood", path, line_number);
          end
          if (build[0] != NUM_LANES || build[1] != int'(SOFT_OUTPUT) || build[2] != int'(QAM256) ||
              build[3] != KMAX || build[4] != LLR_W || build[5] != GROUPS_PER_BANK) begin
            $fatal(1, "%s was generated for another build: %s", path, line);
          end
          continue;
        end
        "C": count = $sscanf(line, "C %h %h %d", item.data, item.user, item.last) - 3;
        "S": count = $sscanf(line, "S %h %h %d", item.data, item.user, item.last) - 3;
        "W":
        count = $sscanf(line, "W %h %h %h %d", item.addr, item.word, item.strb, item.result) - 4;
        "M":
        count = $sscanf(line, "M %h %h %h %d", item.addr, item.word, item.strb, item.result) - 4;
        "R": count = $sscanf(line, "R %h %h %d", item.addr, item.word, item.result) - 3;
        "Q": count = $sscanf(line, "Q %d", item.result) - 1;
        "D": count = $sscanf(line, "D %d %d", item.result, item.timeout) - 2;
        "X": count = 0;
        "Y":
        count = $sscanf(line, "Y %d %d %d %d", item.chan_at, item.samp_at, item.stall,
                        item.irq_high) - 4;
        "P": count = $sscanf(line, "P %d %h", item.timeout, item.word) - 2;
        default: count = -1;
      endcase
      if (count != 0) $fatal(1, "%s:%0d: line not understood: %s", path, line_number, line);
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
      u_out.push(out_data, out_user, out_last);
    end
    $fclose(fd);
    $display("case %s, model seed %0d: %0d events, %0d m_out beats expected", case_name,
             model_seed, events.size(), u_out.expected.size());
  endtask

  function automatic void check_reset_outputs(input string when);
    if (s_chan_tready !== 1'b0 || s_samp_tready !== 1'b0 || m_out_tvalid !== 1'b0 ||
        pready !== 1'b0 || irq !== 1'b0) begin
      $error(
          "%s: s_chan_tready %b s_samp_tready %b m_out_tvalid %b pready %b irq %b, all must be low",
          when, s_chan_tready, s_samp_tready, m_out_tvalid, pready, irq);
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
    return item.kind == "W" && item.addr == 12'h008 && item.strb[0] && item.word[1];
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
      if (events[n].kind inside {"S", "D", "X", "Y"}) break;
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
      if (events[n].kind inside {"D", "Q", "X", "Y"}) break;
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
  task automatic wait_streams(input int chan_count, input int samp_count);
    while (u_chan.accepted < chan_count || u_samp.accepted < samp_count) @(negedge clk);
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
                                     input int samp_listed);
    int chan_taken = int'(u_chan.accepted) - chan_base;
    int samp_taken = int'(u_samp.accepted) - samp_base;
    $display(
        "reset %0d in traffic at cycle %0d: %0d s_chan and %0d of %0d s_samp beats taken, %0d m_out beats out",
        traffic_resets, cycle, chan_taken, samp_taken, samp_listed, u_out.received);
    if (item.chan_at > 0) begin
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
  endtask

  task automatic reset_in_traffic(input event_t item, input int chan_base, input int samp_base,
                                  input int samp_listed);
    longint unsigned limit = cycle + TRAFFIC_TIMEOUT;
    int unsigned refused = 0;
    while (int'(u_chan.accepted) - chan_base < item.chan_at ||
           int'(u_samp.accepted) - samp_base < item.samp_at) begin
      @(negedge clk);
      if (cycle > limit) begin
        $fatal(1, "line %0d: %0d s_chan and %0d s_samp beats taken, reset waits for %0d and %0d",
               item.line, int'(u_chan.accepted) - chan_base, int'(u_samp.accepted) - samp_base,
               item.chan_at, item.samp_at);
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

    traffic_resets++;
    check_traffic_state(item, chan_base, samp_base, samp_listed);
    pulse_reset();
    u_out.hold = 1'b0;
    u_chan.flush();
    u_samp.flush();
    u_out.cut();
    early_guard = 1'b0;
    early_samp_guard = 1'b0;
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

  // the write completes in the cycle in which s_chan takes the beat listed after it, which the
  // block must take as the first beat of a job while s_chan_tready is high
  task automatic write_at_beat(input event_t item, input event_t beat);
    int unsigned chan_before = u_chan.accepted;
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    if (beat.kind != "C") $fatal(1, "line %0d: no s_chan beat follows", item.line);
    u_chan.push(beat.data[CHAN_DATA_W-1:0], beat.user, beat.last, 1'b1);
    u_apb.access(1'b1, item.addr, item.word, item.strb, rdata, slverr);
    if (slverr !== item.result[0]) begin
      $error("line %0d: write 0x%03h: expected pslverr %0d, got %b", item.line, item.addr,
             item.result, slverr);
      errors++;
    end
    if (u_chan.accepted != chan_before + 1 || chan_taken_cycle != apb_done_cycle) begin
      $error(
          "line %0d: the write completed in cycle %0d and s_chan took %0d beats, the last in cycle %0d",
          item.line, apb_done_cycle, u_chan.accepted - chan_before, chan_taken_cycle);
      errors++;
    end
  endtask

  task automatic run_events();
    int meet_index = -1;
    int chan_count = 0;
    int samp_count = 0;
    int chan_base = 0;
    int samp_base = 0;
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
          else if (n == meet_index) meet_index = -1;
          else u_chan.push(item.data[CHAN_DATA_W-1:0], item.user, item.last);
          chan_count++;
        end
        "S": begin
          if (n == early_samp_index) early_samp_guard = 1'b0;
          else u_samp.push(item.data, item.user[SAMP_USER_W-1:0], item.last);
          samp_count++;
        end
        "P": pause_inputs(item);
        "Y": begin
          reset_in_traffic(item, chan_base, samp_base, samp_count - samp_base);
          chan_count = int'(u_chan.accepted);
          samp_count = int'(u_samp.accepted);
          chan_base  = chan_count;
          samp_base  = samp_count;
          offer_early(n + 1, early_index);
          offer_early_samp(n + 1, early_samp_index);
        end
        default: begin
          wait_streams(chan_count, samp_count);
          case (item.kind)
            "W", "R": begin
              u_apb.access(item.kind == "W", item.addr, item.word, item.strb, rdata, slverr);
              if (slverr !== item.result[0] || (item.kind == "R" && rdata !== item.word)) begin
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
            "M": begin
              if (n + 1 >= events.size()) $fatal(1, "line %0d: no s_chan beat follows", item.line);
              write_at_beat(item, events[n+1]);
              meet_index = n + 1;
            end
            "X": begin
              pulse_reset();
              offer_early(n + 1, early_index);
              offer_early_samp(n + 1, early_samp_index);
            end
            default: $fatal(1, "line %0d: unknown event", item.line);
          endcase
        end
      endcase
    end
    wait_streams(chan_count, samp_count);
  endtask

  // steady state starts after the first eighth of the vectors
  task automatic report_measures();
    int total = samp_accept_cycle.size();
    int first = total / 8;
    int gap_count[int];
    string histogram = "";
    int gap_max = 0;
    longint unsigned latency_max = 0;
    real latency_sum = 0.0;
    real interval;
    if (total < 16) begin
      $display("MEASURE skipped: %0d vectors", total);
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
    $display("MEASURE issue_interval_cycles=%0.2f", interval);
    $display("MEASURE issue_gap_max_cycles=%0d", gap_max);
    $display("MEASURE issue_gap_histogram=%s", histogram.substr(1, histogram.len() - 1));
    $display("MEASURE samp_stall_steady_cycles=%0d",
             samp_stalls_before[total-1] - samp_stalls_before[first]);
    if (stall_free && samp_stalls_before[total-1] != samp_stalls_before[first]) begin
      $error("s_samp stalled in steady state");
      errors++;
    end
    $display("MEASURE samp_stall_startup_cycles=%0d", samp_stalls_before[first]);
    if (u_out.offer_cycle.size() != total) begin
      $display("MEASURE latency skipped: %0d vectors, %0d output beats", total,
               u_out.offer_cycle.size());
      return;
    end
    for (int n = 0; n < total; n++) begin
      longint unsigned latency = u_out.offer_cycle[n] - samp_accept_cycle[n];
      if (latency > latency_max) latency_max = latency;
      latency_sum += real'(latency);
    end
    $display("MEASURE latency_k16_cycles=%0d", latency_max);
    if (latency_limit != 0 && latency_max > latency_limit) begin
      $error("latency of %0d cycles exceeds the limit of %0d", latency_max, latency_limit);
      errors++;
    end
    $display("MEASURE latency_k16_mean_cycles=%0.1f", latency_sum / real'(total));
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
    stall_free  = $test$plusargs("stall_free");
    samp_rate   = $test$plusargs("samp_rate");
    ready_check = 1'b1;
    void'($value$plusargs("ready_check=%d", ready_check));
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
    run_events();

    while (u_out.received < u_out.expected.size()) begin
      @(negedge clk);
      if (cycle - last_progress > longint'(END_TIMEOUT)) begin
        $fatal(1, "end of stimulus: %0d of %0d m_out beats arrived", u_out.received,
               u_out.expected.size());
      end
    end
    repeat (200) @(negedge clk);

    if (measure) report_measures();
    if (ready_changes > 0)
      $display("s_chan_tready or s_samp_tready changed between edges %0d times", ready_changes);
    errors += u_out.errors;
    if (u_out.received != u_out.expected.size()) begin
      $error("%0d m_out beats arrived, %0d expected", u_out.received, u_out.expected.size());
      errors++;
    end
    $display(
        "case %s: %0d s_chan beats, %0d s_samp beats, %0d apb transfers, %0d m_out beats, %0d cycles",
        case_name, u_chan.accepted, u_samp.accepted, u_apb.transfers, u_out.received, cycle);
    if (traffic_resets != 0) begin
      $display("%0d resets in traffic, %0d expected m_out beats of the jobs they cut never left",
               traffic_resets, u_out.cut_beats);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
