module tb_top_out_checker #(
    parameter int DATA_W = 288,
    parameter int USER_W = 16,
    parameter int LLR_W = 8,
    parameter bit SOFT_OUTPUT = 1'b1,
    parameter int NUM_SLOTS = 32,
    parameter int unsigned LAYERS_MAX = 4,
    parameter int DETAIL_LIMIT = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              active,
    input  logic [DATA_W-1:0] tdata,
    input  logic [USER_W-1:0] tuser,
    input  logic              tlast,
    input  logic              tvalid,
    output logic              tready
);

  localparam int LAYER_SLOTS = NUM_SLOTS / LAYERS_MAX;
  localparam int HARD_LSB = SOFT_OUTPUT ? NUM_SLOTS * LLR_W : 0;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    logic last;
  } beat_t;

  beat_t expected[$];
  longint unsigned offer_cycle[$];
  int unsigned ready_pct;
  int unsigned received;
  int unsigned mismatches;
  int unsigned errors;
  longint unsigned cycle;
  bit hold;
  int stop_at;
  bit release_once;
  int unsigned phase_end[$];
  bit phase_job[int];
  bit after_cut;
  int unsigned cut_beats;
  time changed_at;
  bit idle_check;
  int unsigned idle_errors;


  function automatic void push(input logic [DATA_W-1:0] data, input logic [USER_W-1:0] user,
                               input logic last);
    beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.last = last;
    expected.push_back(beat);
  endfunction

  function automatic void mark_cut();
    phase_end.push_back(expected.size());
  endfunction

  // a reset in traffic drops the beats of its phase that did not leave, and beats after it must
  // belong to the jobs of the next phase
  function automatic void cut();
    int unsigned next;
    if (phase_end.size() == 0) begin
      $error("reset in traffic with no phase mark in the expected file");
      errors++;
      return;
    end
    if (received < phase_end[0]) begin
      cut_beats += phase_end[0] - received;
      received = phase_end[0];
    end
    void'(phase_end.pop_front());
    next = phase_end.size() != 0 ? phase_end[0] : expected.size();
    phase_job.delete();
    for (int unsigned n = received; n < next; n++) phase_job[int'(expected[n].user[7:0])] = 1'b1;
    after_cut = 1'b1;
  endfunction

  function automatic string describe(input beat_t want, input beat_t got);
    string text = "";
    logic [NUM_SLOTS-1:0] hard_want = want.data[HARD_LSB+:NUM_SLOTS];
    logic [NUM_SLOTS-1:0] hard_got = got.data[HARD_LSB+:NUM_SLOTS];
    if (SOFT_OUTPUT) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic signed [LLR_W-1:0] llr_want = want.data[slot*LLR_W+:LLR_W];
        logic signed [LLR_W-1:0] llr_got = got.data[slot*LLR_W+:LLR_W];
        if (llr_want != llr_got) begin
          text = {
            text,
            $sformatf(
                "\n    llr slot %0d (layer %0d bit %0d): expected %0d, got %0d",
                slot,
                slot / LAYER_SLOTS,
                slot % LAYER_SLOTS,
                llr_want,
                llr_got
            )
          };
        end
      end
    end
    if (hard_want != hard_got) begin
      text = {
        text,
        $sformatf(
            "\n    hard bits: expected %0h, got %0h (differ %0h)",
            hard_want,
            hard_got,
            hard_want ^ hard_got
        )
      };
    end
    if (want.user != got.user) begin
      text = {
        text,
        $sformatf(
            "\n    tuser: expected %04h, got %04h (job id %0d/%0d, sat %0b/%0b,",
            want.user,
            got.user,
            want.user[7:0],
            got.user[7:0],
            want.user[8],
            got.user[8]
        ),
        $sformatf(
            " clipped %0b/%0b, pad %0b/%0b)", want.user[9], got.user[9], want.user[10], got.user[10]
        )
      };
    end
    if (want.last != got.last) begin
      text = {text, $sformatf("\n    tlast: expected %0b, got %0b", want.last, got.last)};
    end
    return text;
  endfunction

  initial begin
    beat_t got;
    beat_t want;
    beat_t held;
    bit stalled;
    bit next_ready;
    tready = 1'b0;
    ready_pct = 100;
    received = 0;
    mismatches = 0;
    errors = 0;
    cycle = 0;
    stalled = 1'b0;
    hold = 1'b0;
    stop_at = -1;
    release_once = 1'b0;
    after_cut = 1'b0;
    cut_beats = 0;
    void'($value$plusargs("ready_pct=%d", ready_pct));
    idle_check  = $test$plusargs("idle_zero");
    idle_errors = 0;
    forever begin
      @(posedge clk);
      cycle++;
      got.data = tdata;
      got.user = tuser;
      got.last = tlast;

      // tlast and tuser are zero whenever tvalid is low, also in and straight after reset
      if (idle_check && active && tvalid === 1'b0 && (tlast !== 1'b0 || tuser !== '0)) begin
        idle_errors++;
        errors++;
        if (idle_errors <= DETAIL_LIMIT) begin
          $error("m_out idle with tlast %b tuser %04h (rst_n %b)", tlast, tuser, rst_n);
        end
      end

      if (active && rst_n) begin
        if (stalled && !tvalid) begin
          $error("m_out beat %0d: tvalid dropped before the beat was taken", received);
          errors++;
        end else if (stalled && got != held) begin
          $error("m_out beat %0d: tdata, tuser or tlast changed while tready was low", received);
          errors++;
        end
        if (tvalid && !stalled) offer_cycle.push_back(cycle);

        if (tvalid && tready) begin
          if (after_cut && !phase_job.exists(int'(got.user[7:0]))) begin
            $error("m_out beat %0d: job id %0d belongs to no job started after the reset",
                   received, got.user[7:0]);
            errors++;
          end
          if (received >= (phase_end.size() != 0 ? phase_end[0] : expected.size())) begin
            $error("m_out beat %0d: no beat expected (%0d in all), got tuser %04h tlast %0b",
                   received, expected.size(), got.user, got.last);
            errors++;
          end else begin
            want = expected[received];
            if (got !== want) begin
              mismatches++;
              errors++;
              if (mismatches <= DETAIL_LIMIT) begin
                $error("m_out beat %0d mismatch%s", received, describe(want, got));
              end else begin
                $error("m_out beat %0d mismatch", received);
              end
            end
          end
          received++;
        end
        stalled = tvalid && !tready;
        held = got;
      end else begin
        stalled = 1'b0;
      end

      // a beat held for an access at its edge is released for exactly one cycle
      #1 next_ready = $urandom_range(99) < ready_pct && !hold;
      if (stop_at >= 0 && int'(received) == stop_at) next_ready = 1'b0;
      if (release_once) begin
        next_ready = 1'b1;
        release_once = 1'b0;
        stop_at = -1;
      end
      if (next_ready != tready) changed_at = $time;
      tready <= next_ready;
    end
  end

endmodule
