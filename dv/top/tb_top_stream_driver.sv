module tb_top_stream_driver #(
    parameter int DATA_W = 32,
    parameter int USER_W = 8,
    parameter string PERIOD_ARG = "period=%d",
    parameter string GAP_ARG = "gap_pct=%d",
    // a stream given this argument is paced on a fixed schedule from a start delay, see below;
    // "" for a stream without one
    parameter string DELAY_ARG = "",
    parameter int DRIVE_DELAY = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [DATA_W-1:0] tdata,
    output logic [USER_W-1:0] tuser,
    output logic              tlast,
    output logic              tvalid,
    input  logic              tready
);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    logic last;
  } beat_t;

  beat_t beats[$];
  int unsigned gap_pct;
  int unsigned period;
  int unsigned since_accept;
  int unsigned start_delay;
  bit scheduled;
  bit slip;
  bit started;
  int slot_wait;
  int unsigned refused;
  int unsigned accepted;
  bit present_next;
  bit taken;
  time changed_at;

  function automatic void push(input logic [DATA_W-1:0] data, input logic [USER_W-1:0] user,
                               input logic last, input bit without_gap = 1'b0);
    beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.last = last;
    beats.push_back(beat);
    if (without_gap) present_next = 1'b1;
  endfunction

  // beats listed ahead of a reset in traffic that the block never took
  function automatic void flush();
    beats.delete();
    present_next = 1'b0;
    started = 1'b0;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data = '0;
    for (int n = 0; n < DATA_W; n += 32) data = (data << 32) | DATA_W'($urandom);
    return data;
  endfunction

  // a beat that is offered when reset hits goes back to the queue head
  initial begin
    beat_t beat;
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    tvalid = 1'b0;
    accepted = 0;
    present_next = 1'b0;
    gap_pct = 0;
    period = 1;
    since_accept = 0;
    start_delay = 0;
    started = 1'b0;
    slot_wait = 0;
    refused = 0;
    // a stream with a gap argument of its own falls back to the common one
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs(GAP_ARG, gap_pct));
    void'($value$plusargs(PERIOD_ARG, period));
    scheduled = DELAY_ARG != "" && $value$plusargs(DELAY_ARG, start_delay);
    slip = $test$plusargs("schedule_slip");
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        if (tvalid) begin
          beat.data = tdata;
          beat.user = tuser;
          beat.last = tlast;
          beats.push_front(beat);
        end
        refused = 0;
        tvalid <= 1'b0;
      end else begin
        taken = tvalid && tready;
        if (tvalid && !tready) refused++;
        if (taken) begin
          accepted++;
          since_accept = 0;
        end else if (since_accept < period) begin
          since_accept++;
        end
        // A scheduled source, as a sample buffer or a decoder that produces a beat every period
        // cycles, offers beat n of the run delay + n * period cycles after the cycle in which it
        // would offer beat 0 without a delay, or in the cycle after beat n-1 is taken if that is
        // later, so a refused beat does not move the beats behind it. slot_wait counts the cycles
        // to the next beat's slot and goes below zero while the source is late. A source whose
        // queue runs dry is no longer late and offers its next beat when it is listed.
        if (scheduled) begin
          if (!started) begin
            if (beats.size() != 0) begin
              started   = 1'b1;
              slot_wait = int'(start_delay);
            end
          end else if (slot_wait > 0 || beats.size() != 0) begin
            slot_wait--;
          end else begin
            slot_wait = 0;
          end
          // with +schedule_slip each refused cycle moves the rest of the schedule back by one
          // cycle, so a source at the block's full rate is not left late for good by a
          // refusal at a job start.
          if (slip && taken) slot_wait += int'(refused);
        end
        if (taken) refused = 0;

        // drive after the edge, so that a ready with a path from these inputs moves mid-cycle
        #(DRIVE_DELAY);
        if (!tvalid || taken) begin
          changed_at = $time;
          // a paced source offers its next beat period cycles after the last one was taken, a
          // scheduled one at its slot
          if (beats.size() != 0 &&
              (scheduled ? started && slot_wait <= 0 : since_accept + 1 >= period) &&
              (present_next || $urandom_range(
                  99
              ) >= gap_pct)) begin
            beat = beats.pop_front();
            if (scheduled) slot_wait += int'(period);
            tdata  <= beat.data;
            tuser  <= beat.user;
            tlast  <= beat.last;
            tvalid <= 1'b1;
            present_next = 1'b0;
          end else begin
            tdata  <= random_data();
            tuser  <= USER_W'($urandom);
            tlast  <= 1'($urandom);
            tvalid <= 1'b0;
          end
        end
      end
    end
  end

endmodule
