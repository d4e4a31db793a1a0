module anp_chan_ingest
  import anp_pkg::*;
#(
    parameter  int LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int QR_BEAT_W  = $clog2(NUM_ANT * NUM_LAYERS_MAX)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [CHAN_DATA_W-1:0] s_chan_tdata,
    input  logic        [    NOISE_W-1:0] s_chan_noise,
    input  logic        [     SLOT_W-1:0] s_chan_slot,
    input  logic                          s_chan_tvalid,
    output logic                          s_chan_tready,
    input  chan_mark_t                    frame_ingest_mark,
    input  cfg_t                          frame_ingest_cfg,
    input  logic        [   JOB_ID_W-1:0] frame_ingest_job_id,
    input  logic                          regs_ingest_enable,
    output logic                          ingest_chan_enable,
    output logic                          ingest_regs_frame_err,
    input  bank_state_e [  NUM_BANKS-1:0] store_bank_state,
    output logic                          ingest_store_start,
    output logic                          ingest_store_start_bank,
    output desc_t                         ingest_store_desc,
    output logic                          ingest_store_close,
    output logic                          ingest_store_close_bank,
    output logic        [   GCOUNT_W-1:0] ingest_store_groups,
    output logic                          ingest_qr_valid,
    input  logic                          qr_ingest_ready,
    output cplx16_t                       ingest_qr_data,
    output logic        [  QR_BEAT_W-1:0] ingest_qr_beat,
    output logic        [    NOISE_W-1:0] ingest_qr_noise,
    output mtag_t                         ingest_qr_tag
);

  localparam int GROUP_BEATS = beats_per_group(LAYERS_MAX);
  localparam int BEAT_W = $clog2(GROUP_BEATS);
  localparam logic [BEAT_W-1:0] FINAL_BEAT = BEAT_W'(GROUP_BEATS - 1);

  typedef struct packed {
    cplx16_t data;
    logic [BEAT_W-1:0] beat;
    logic [NOISE_W-1:0] noise;
    mtag_t tag;
  } qr_beat_t;

  // beat fields
  logic [NOISE_W-1:0] beat_noise;
  logic [SLOT_W-1:0] beat_slot;

  // job and group state
  logic job_open_q;
  logic job_bank_q;
  logic next_bank_q;
  logic [BEAT_W-1:0] beat_q;
  logic [GROUP_W-1:0] group_q;
  logic [NOISE_W-1:0] group_noise_q;
  logic group_last_q;
  logic pad_q;
  logic switch_q;

  // decisions
  logic out_room;
  logic next_free;
  logic beat_fire;
  logic job_start;
  logic send_beat;
  logic pad_beat;
  logic emit;
  logic switch_now;
  logic switch_close;
  logic group_end;
  logic job_close;
  logic group_last_now;
  logic frame_err;
  logic [GROUP_W-1:0] group_now;
  logic bank_now;
  logic [GCOUNT_W-1:0] groups_sent;

  // output register
  logic out_valid;
  qr_beat_t out_beat;
  qr_beat_t qr_beat;

  if ((LAYERS_MAX != 4) && (LAYERS_MAX != 8)) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  assign beat_noise = s_chan_noise;
  assign beat_slot  = s_chan_slot;

  assign next_free  = (store_bank_state[next_bank_q] == BANK_FREE);

  // ready before looking at tvalid. A job's first beat waits for the open job to close
  always_comb begin
    s_chan_tready = 1'b0;
    if (regs_ingest_enable && !pad_q) begin
      if (frame_ingest_mark.drop) begin
        s_chan_tready = 1'b1;
      end else if (frame_ingest_mark.start) begin
        s_chan_tready = !job_open_q && next_free && out_room;
      end else begin
        s_chan_tready = job_open_q && out_room;
      end
    end
  end

  // no bank term here, so that beats the framing rules drop never wait for a bank, and
  // the stage depth alone limits a new job's beats that wait for one
  assign ingest_chan_enable = regs_ingest_enable && !pad_q;

  assign beat_fire = s_chan_tvalid && s_chan_tready;
  assign send_beat = beat_fire && !frame_ingest_mark.drop;
  assign job_start = send_beat && frame_ingest_mark.start;
  assign pad_beat = pad_q && out_room;
  assign emit = send_beat || pad_beat;

  // a slot change closes the job without taking the beat
  assign switch_now = s_chan_tvalid && regs_ingest_enable && !pad_q && job_open_q &&
      frame_ingest_mark.start && !frame_ingest_mark.drop;
  assign switch_close = switch_now && (beat_q == '0);

  assign group_last_now = (send_beat && (beat_q == '0)) ? frame_ingest_mark.last_group :
      group_last_q;
  assign group_now = job_start ? '0 : group_q;
  assign bank_now = job_start ? next_bank_q : job_bank_q;
  assign group_end = emit && (beat_q == FINAL_BEAT);
  assign job_close = (group_end && (group_last_now || switch_q)) || switch_close;
  assign groups_sent = GCOUNT_W'(group_q) + GCOUNT_W'(group_end);

  // errors found at the port are raised as the beat leaves the stage
  assign frame_err = (beat_fire && frame_ingest_mark.error) || switch_now;

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q  <= 1'b0;
      job_bank_q  <= 1'b0;
      next_bank_q <= 1'b0;
    end else if (job_start) begin
      job_open_q  <= 1'b1;
      job_bank_q  <= next_bank_q;
      next_bank_q <= !next_bank_q;
    end else if (job_close) begin
      job_open_q <= 1'b0;
    end
  end

  // beat and group counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (switch_close) begin
      beat_q <= '0;
    end else if (emit) begin
      beat_q <= beat_q + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (job_close) begin
      group_q <= '0;
    end else if (group_end) begin
      group_q <= group_now + GROUP_W'(1);
    end else if (job_start) begin
      group_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_noise_q <= '0;
      group_last_q  <= 1'b0;
    end else if (send_beat && (beat_q == '0)) begin
      group_noise_q <= beat_noise;
      group_last_q  <= frame_ingest_mark.last_group;
    end
  end

  // padding after an early tlast or a slot change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_q <= 1'b0;
    end else if (group_end) begin
      pad_q <= 1'b0;
    end else if ((send_beat && frame_ingest_mark.early_end) || (switch_now && (beat_q != '0))) begin
      pad_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_q <= 1'b0;
    end else if (group_end) begin
      switch_q <= 1'b0;
    end else if (switch_now && (beat_q != '0)) begin
      switch_q <= 1'b1;
    end
  end

  // messages
  assign ingest_store_start = job_start;
  assign ingest_store_start_bank = next_bank_q;
  assign ingest_store_desc = '{
          cfg: frame_ingest_cfg,
          job_id: frame_ingest_job_id,
          slot: beat_slot
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_store_close <= 1'b0;
      ingest_store_close_bank <= 1'b0;
      ingest_store_groups <= '0;
      ingest_regs_frame_err <= 1'b0;
    end else begin
      ingest_store_close <= job_close;
      ingest_store_close_bank <= job_bank_q;
      ingest_store_groups <= groups_sent;
      ingest_regs_frame_err <= frame_err;
    end
  end

  // beats to the qr unit
  assign out_beat.data  = send_beat ? cplx16_t'(s_chan_tdata) : '0;
  assign out_beat.beat  = beat_q;
  assign out_beat.noise = (send_beat && (beat_q == '0)) ? beat_noise : group_noise_q;
  assign out_beat.tag   = '{bank: bank_now, group: group_now};

  anp_skid #(
      .WIDTH($bits(qr_beat_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (out_room),
      .in_data  (out_beat),
      .out_valid(out_valid),
      .out_ready(qr_ingest_ready),
      .out_data (qr_beat)
  );

  assign ingest_qr_valid = out_valid;
  assign ingest_qr_data  = qr_beat.data;
  assign ingest_qr_beat  = QR_BEAT_W'(qr_beat.beat);
  assign ingest_qr_noise = qr_beat.noise;
  assign ingest_qr_tag   = qr_beat.tag;

endmodule
