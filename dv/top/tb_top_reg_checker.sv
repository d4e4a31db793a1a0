module tb_top_reg_checker #(
    parameter int unsigned NUM_LANES = 2,
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter bit QAM256 = 1'b1,
    parameter bit QAM1024 = 1'b0,
    parameter int unsigned KMAX = 32,
    parameter int unsigned LLR_W = 8,
    parameter int unsigned GROUPS_PER_BANK = 1024,
    parameter int unsigned LAYERS_MAX = 4,
    parameter bit PRIOR_INPUT = 1'b0,
    parameter int DETAIL_LIMIT = 12
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        chan_ready,
    input logic        samp_ready,
    input logic        prior_ready,
    input logic        chan_taken,
    input logic        samp_taken,
    input logic        out_taken,
    input logic        out_last,
    input logic [ 7:0] out_job,
    input logic        irq
);

  localparam int NUM_IRQ = 8;
  localparam int STATS_DEPTH = 8;
  localparam int CFG_TAKEN = 0;
  localparam int JOB_DONE = 1;
  localparam int COMMIT_ERR = 2;
  localparam logic [31:0] ID_VALUE = 32'h414E_5001;
  localparam int NUM_SHADOW = 5;
  localparam logic [31:0] CFG_MASK[NUM_SHADOW] = '{
      32'h1F3F_FFFF,
      32'h00FF_0FFF,
      32'h0000_7FFF,
      32'h0000_1FFF,
      32'h0000_00FF
  };
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    int phase;
    int number;
    int chan_first;
    int chan_last;
    int samp_first;
    int samp_last;
    int job_id;
    int slot;
    int armed;
  } note_t;

  typedef struct {
    note_t note;
    longint unsigned chan_first_at;
    longint unsigned chan_third_at;
    longint unsigned chan_last_at;
    longint unsigned samp_first_at;
    longint unsigned samp_last_at;
    longint unsigned out_first_at;
    longint unsigned out_last_at;
  } job_t;

  typedef struct {
    int job_id;
    int clip;
    int sat;
    longint unsigned from;
    longint unsigned by;
  } entry_t;

  typedef struct {
    int bit_index;
    longint unsigned from;
    longint unsigned by;
  } window_t;

  bit enabled;
  bit trace;
  bit chan_allowed;
  bit samp_allowed;
  bit prior_allowed;
  int unsigned done_delay;
  int unsigned errors;
  int unsigned checked[string];
  int unsigned ranged;
  int unsigned unmapped;

  note_t notes[$];
  int stats_clip[string];
  int stats_sat[string];
  int commit_reasons[$];

  // state that the specification fixes from the port events
  int phase;
  longint unsigned cycle;
  job_t jobs[$];
  int job_at_chan[int];
  int job_of_id[int];
  int chan_index;
  int samp_index;
  bit enable;
  logic [31:0] shadow[NUM_SHADOW];
  logic [NUM_IRQ-1:0] irq_enable;
  logic [10:0] commit_err;
  bit armed;
  bit configured;
  logic [31:0] job_info;
  bit [NUM_IRQ-1:0] must;
  bit [NUM_IRQ-1:0] may;
  window_t windows[$];
  entry_t fifo[$];
  int popped;
  int bank_pos[2];

  function automatic string key(input int job_id);
    return $sformatf("%0d.%0d", phase, job_id);
  endfunction

  function automatic void add_job(input int fields[9]);
    note_t note = '{
        phase: fields[0],
        number: fields[1],
        chan_first: fields[2],
        chan_last: fields[3],
        samp_first: fields[4],
        samp_last: fields[5],
        job_id: fields[6],
        slot: fields[7],
        armed: fields[8]
    };
    notes.push_back(note);
  endfunction

  function automatic void add_stats(input int note_phase, input int job_id, input int clip,
                                    input int sat);
    string name = $sformatf("%0d.%0d", note_phase, job_id);
    stats_clip[name] = clip;
    stats_sat[name]  = sat;
  endfunction

  function automatic void note_commit(input int reasons);
    commit_reasons.push_back(reasons);
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors <= DETAIL_LIMIT) $error("register check, cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear_state();
    jobs.delete();
    job_at_chan.delete();
    job_of_id.delete();
    chan_index = 0;
    samp_index = 0;
    chan_allowed = 1'b0;
    samp_allowed = 1'b0;
    prior_allowed = 1'b0;
    enable = 1'b0;
    shadow = '{default: '0};
    irq_enable = '0;
    commit_err = '0;
    armed = 1'b0;
    configured = 1'b0;
    job_info = '0;
    must = '0;
    may = '0;
    windows.delete();
    fifo.delete();
    popped   = 0;
    bank_pos = '{0, 0};
    foreach (notes[n]) begin
      job_t job;
      if (notes[n].phase != phase) continue;
      job.note = notes[n];
      job.chan_first_at = NEVER;
      job.chan_third_at = NEVER;
      job.chan_last_at = NEVER;
      job.samp_first_at = NEVER;
      job.samp_last_at = NEVER;
      job.out_first_at = NEVER;
      job.out_last_at = NEVER;
      job_at_chan[notes[n].chan_first] = jobs.size();
      jobs.push_back(job);
    end
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    return addr[1:0] == 2'b00 && (addr <= 12'h034 || (addr >= 12'h040 && addr <= 12'h04C));
  endfunction

  // CFG0 to CFG3, then CFG4 past BUILD1
  function automatic int shadow_index(input logic [11:0] addr);
    return addr == 12'h034 ? 4 : int'(addr - 12'h020) / 4;
  endfunction

  function automatic logic [31:0] build_word();
    return 32'(NUM_LANES) | 32'(SOFT_OUTPUT) << 2 | 32'(QAM256) << 3 | 32'(LLR_W) << 4 |
        32'(KMAX) << 8 | 32'(GROUPS_PER_BANK % 65536) << 16;
  endfunction

  // an entry is in the FIFO from cycle by on, and may be from cycle from on
  function automatic int head_state(output entry_t head);
    if (fifo.size() == 0 || fifo[0].from > cycle) return 0;
    head = fifo[0];
    return fifo[0].by <= cycle ? 2 : 1;
  endfunction

  function automatic bit fifo_head_known();
    entry_t head;
    return head_state(head) == 2;
  endfunction

  // bank positions count 4 a job: FREE before it, FILL, READY, READ, then FREE after it
  function automatic void bank_bounds(input int bank, output int low, output int high);
    low  = 0;
    high = 1 << 30;
    foreach (jobs[n]) begin
      int base;
      if (jobs[n].note.number % 2 != bank) continue;
      base = 4 * (jobs[n].note.number / 2);
      if (jobs[n].out_last_at < cycle) low = base + 4 > low ? base + 4 : low;
      else if (jobs[n].out_first_at < cycle) low = base + 3 > low ? base + 3 : low;
      if (jobs[n].samp_first_at < cycle && base + 2 > low) low = base + 2;
      if (jobs[n].chan_third_at < cycle && base + 1 > low) low = base + 1;
      if (jobs[n].chan_first_at >= cycle) high = base < high ? base : high;
      else if (jobs[n].chan_last_at >= cycle) high = base + 1 < high ? base + 1 : high;
      else if (jobs[n].note.samp_first < 0) continue;
      else if (jobs[n].samp_first_at >= cycle) high = base + 2 < high ? base + 2 : high;
      else if (jobs[n].samp_last_at >= cycle) high = base + 3 < high ? base + 3 : high;
    end
  endfunction

  function automatic void check_banks(input logic [31:0] value);
    for (int bank = 0; bank < 2; bank++) begin
      int low;
      int high;
      int state = int'(value[2+2*bank+:2]);
      int found = -1;
      bank_bounds(bank, low, high);
      if (bank_pos[bank] > low) low = bank_pos[bank];
      for (int pos = low; pos <= high && pos < low + 4; pos++) begin
        if (pos % 4 == state) begin
          found = pos;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "STATUS bank %0d state %0d, allowed positions %0d to %0d (job %0d)",
             bank,
             state,
             low,
             high,
             low / 4 * 2 + bank
             ));
      end else begin
        if (low != high) ranged++;
        bank_pos[bank] = found;
      end
    end
  endfunction

  // a read must give every bit that is fixed and may give either value where the spec leaves
  // the cycle open
  function automatic void check_read(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] want = '0;
    logic [31:0] care = '1;
    entry_t head;
    int head_seen = head_state(head);
    string name = $sformatf("%03h", addr);
    case (addr)
      12'h000: want = ID_VALUE;
      12'h004: want = build_word();
      12'h008: want = 32'(enable);
      12'h00C: begin
        want = 32'(armed) | 32'(configured) << 1 | 32'(head_seen == 2) << 6;
        care = 32'hFFFF_FFC3;
        if (head_seen == 1) care[6] = 1'b0;
        check_banks(value);
      end
      12'h010: begin
        want = 32'(must);
        care = ~32'(must ^ may);
      end
      12'h014: want = 32'(irq_enable);
      12'h018: want = 32'(commit_err);
      12'h01C: want = job_info;
      12'h020, 12'h024, 12'h028, 12'h02C, 12'h034: want = shadow[shadow_index(addr)];
      12'h030: want = 32'(QAM1024) | 32'(LAYERS_MAX == 8) << 1 | 32'(PRIOR_INPUT) << 2;
      12'h040: if (head_seen != 0) want = 32'(head.job_id) | 32'h100;
      12'h044: if (head_seen != 0) want = 32'(head.clip);
      12'h048: if (head_seen != 0) want = 32'(head.sat);
      default: want = '0;
    endcase
    if (addr inside {12'h040, 12'h044, 12'h048} && head_seen == 1) begin
      if (value !== 32'h0 && value !== want) begin
        fail($sformatf(
             "read 0x%03h: %08h, expected %08h or 0 while the entry of job %0d enters",
             addr,
             value,
             want,
             head.job_id
             ));
      end
      ranged++;
    end else if (((value ^ want) & care) !== 32'h0) begin
      fail($sformatf("read 0x%03h: %08h, expected %08h in bits %08h", addr, value, want, care));
    end
    if (care != '1) ranged++;
    if (trace) $display("register checker: cycle %0d read 0x%03h %08h", cycle, addr, value);
    if (checked.exists(name)) checked[name]++;
    else checked[name] = 1;
  endfunction

  function automatic void set_exact(input int bit_index);
    must[bit_index] = 1'b1;
    may[bit_index]  = 1'b1;
  endfunction

  function automatic void set_window(input int bit_index);
    window_t window = '{bit_index: bit_index, from : cycle + done_delay, by: cycle + done_delay};
    windows.push_back(window);
  endfunction

  function automatic void clear_bits(input logic [NUM_IRQ-1:0] bits);
    for (int b = 0; b < NUM_IRQ; b++) begin
      if (!bits[b]) continue;
      must[b] = 1'b0;
      may[b]  = 1'b0;
      foreach (windows[w]) if (windows[w].bit_index == b) may[b] = 1'b1;
    end
  endfunction

  // order within one edge: a clear, then the job start, then the other write effects
  function automatic void apply_write(input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, input bit late);
    logic [31:0] mask;
    for (int n = 0; n < 4; n++) mask[8*n+:8] = {8{strb[n]}};
    if (!mapped(addr)) return;
    if (!late) begin
      if (addr == 12'h010) clear_bits(NUM_IRQ'(data & mask));
      return;
    end
    case (addr)
      12'h008:
      if (strb[0]) begin
        enable = data[0];
        if (data[1]) begin
          if (commit_reasons.size() == 0) begin
            fail("commit without the model's result");
          end else begin
            int reasons = commit_reasons.pop_front();
            if (reasons == 0) begin
              armed = 1'b1;
              configured = 1'b1;
            end else begin
              commit_err = 11'(reasons);
              set_exact(COMMIT_ERR);
            end
          end
        end
      end
      12'h014: irq_enable = NUM_IRQ'((32'(irq_enable) & ~mask) | (data & mask));
      12'h020, 12'h024, 12'h028, 12'h02C, 12'h034: begin
        int index = shadow_index(addr);
        shadow[index] = ((shadow[index] & ~mask) | (data & mask)) & CFG_MASK[index];
      end
      12'h04C: begin
        entry_t head;
        case (head_state(
            head
        ))
          2: begin
            void'(fifo.pop_front());
            popped++;
          end
          1: fail("pop while the head entry may still be entering, the case cannot be followed");
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  function automatic void chan_event();
    if (job_at_chan.exists(chan_index)) begin
      int n = job_at_chan[chan_index];
      if (jobs[n].note.armed != int'(armed)) begin
        fail($sformatf(
             "job %0d starts with ARMED %0d here and %0d in the model", n, armed, jobs[n].note.armed
             ));
      end
      $display("register checker: job %0d starts in cycle %0d with ARMED %0d", n, cycle, armed);
      if (armed) set_exact(CFG_TAKEN);
      armed = 1'b0;
      job_info = 32'(jobs[n].note.job_id) | 32'h100 | 32'(jobs[n].note.slot) << 16;
      job_of_id[jobs[n].note.job_id] = n;
      jobs[n].chan_first_at = cycle;
    end
    foreach (jobs[n]) begin
      if (jobs[n].note.chan_first + 2 == chan_index) jobs[n].chan_third_at = cycle;
      if (jobs[n].note.chan_last == chan_index) jobs[n].chan_last_at = cycle;
    end
    chan_index++;
  endfunction

  function automatic void samp_event();
    foreach (jobs[n]) begin
      if (jobs[n].note.samp_first == samp_index) jobs[n].samp_first_at = cycle;
      if (jobs[n].note.samp_last == samp_index) jobs[n].samp_last_at = cycle;
    end
    samp_index++;
  endfunction

  function automatic void out_event();
    int n;
    entry_t entry;
    if (!job_of_id.exists(int'(out_job))) begin
      fail($sformatf("m_out beat of job id %0d, which has not started", out_job));
      return;
    end
    n = job_of_id[int'(out_job)];
    if (jobs[n].out_first_at == NEVER) jobs[n].out_first_at = cycle;
    if (!out_last) return;
    jobs[n].out_last_at = cycle;
    set_window(JOB_DONE);
    if (!stats_clip.exists(key(int'(out_job)))) begin
      fail($sformatf("no model statistics for job id %0d", out_job));
      return;
    end
    if (fifo.size() >= STATS_DEPTH) begin
      fail("the statistics FIFO is full at a job end, which the checker does not follow");
      return;
    end
    entry = '{
        job_id: int'(out_job),
        clip: stats_clip[key(int'(out_job))],
        sat: stats_sat[key(int'(out_job))],
        from : cycle + done_delay,
        by: cycle + done_delay
    };
    fifo.push_back(entry);
  endfunction

  function automatic void final_check();
    if (fifo.size() != 0) fail($sformatf("%0d statistics entries were never read", fifo.size()));
  endfunction

  function automatic void report();
    string text = "";
    if (!enabled) return;
    foreach (checked[name]) text = {text, $sformatf(" %s:%0d", name, checked[name])};
    $display(
        "register checker: reads by address%s, %0d with a range, %0d unmapped accesses, %0d entries popped",
        text, ranged, unmapped, popped);
  endfunction

  initial begin
    enabled = $test$plusargs("reg_check");
    trace = $test$plusargs("reg_trace");
    done_delay = 2;
    void'($value$plusargs("done_delay=%d", done_delay));
    errors = 0;
    ranged = 0;
    unmapped = 0;
    phase = -1;
    cycle = 0;
    clear_state();
  end

  always @(negedge rst_n) begin
    phase++;
    clear_state();
  end

  bit done;
  logic [11:0] addr;

  always @(posedge clk) begin
    cycle++;
    if (enabled && rst_n) begin
      done = psel && penable && pready;
      addr = paddr;

      // windows that open or close at this edge
      for (int w = windows.size() - 1; w >= 0; w--) begin
        if (windows[w].from <= cycle) may[windows[w].bit_index] = 1'b1;
        if (windows[w].by <= cycle) begin
          must[windows[w].bit_index] = 1'b1;
          windows.delete(w);
        end
      end

      // irq against the sticky bits and the enables as they stand
      if (irq !== 1'b1 && |(must & irq_enable)) begin
        fail($sformatf("irq low, IRQ_STATUS holds %02h and IRQ_ENABLE %02h", must, irq_enable));
      end
      if (irq !== 1'b0 && !(|(may & irq_enable))) begin
        fail($sformatf(
             "irq high, IRQ_STATUS can hold only %02h and IRQ_ENABLE is %02h", may, irq_enable));
      end

      // the ready flops follow ENABLE and CONFIGURED one cycle late
      if (chan_ready !== 1'b0 && !chan_allowed) begin
        fail($sformatf(
             "s_chan_tready high, ENABLE %0d CONFIGURED %0d in the cycle before", enable, configured
             ));
      end
      if (samp_ready !== 1'b0 && !samp_allowed)
        fail("s_samp_tready high, ENABLE 0 in the cycle before");
      if (prior_ready !== 1'b0 && !prior_allowed) begin
        fail($sformatf("s_prior_tready high, PRIOR_INPUT %0d and ENABLE %0d in the cycle before",
                       PRIOR_INPUT, enable));
      end
      chan_allowed = enable && configured;
      samp_allowed = enable;
      prior_allowed = PRIOR_INPUT && enable;

      if (done) begin
        if (pslverr !== !mapped(addr)) begin
          fail($sformatf("%s 0x%03h: pslverr %b", pwrite ? "write" : "read", addr, pslverr));
        end
        if (!mapped(addr)) unmapped++;
        if (!pwrite) begin
          if (!mapped(addr)) begin
            if (prdata !== 32'h0)
              fail($sformatf("read 0x%03h: %08h from an unmapped address", addr, prdata));
          end else begin
            check_read(addr, prdata);
          end
        end
      end

      // effects of this edge, visible from the next one
      if (done && pwrite) apply_write(addr, pwdata, pstrb, 1'b0);
      if (chan_taken) chan_event();
      if (done && pwrite) apply_write(addr, pwdata, pstrb, 1'b1);
      if (samp_taken) samp_event();
      if (out_taken) out_event();
    end
  end

endmodule
