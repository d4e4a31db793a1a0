module anp_chan_ingest_frame
  import anp_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   port_frame_valid,
    input  logic [CHAN_USER_W-1:0] port_frame_user,
    input  logic                   port_frame_last,
    input  cfg_t                   regs_frame_cfg,
    input  logic [   JOB_ID_W-1:0] regs_frame_job_id,
    output logic                   frame_regs_job_start,
    output logic [     SLOT_W-1:0] frame_regs_slot,
    input  logic                   ingest_frame_job_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     SLOT_W-1:0] ingest_frame_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output cfg_t                   frame_ingest_cfg,
    output logic [   JOB_ID_W-1:0] frame_ingest_job_id
);

  localparam int BEAT_W = $clog2(BEATS_PER_GROUP);
  localparam logic [BEAT_W-1:0] FINAL_BEAT = BEAT_W'(BEATS_PER_GROUP - 1);
  localparam int ACC_W = SUBC_W + 1;
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    cfg_t cfg;
    logic [JOB_ID_W-1:0] job_id;
    logic [SLOT_W-1:0] slot;
  } job_entry_t;

  // beat fields
  logic beat_last_group;
  logic [SLOT_W-1:0] beat_slot;

  // job framing as seen at the port
  logic job_open_q;
  logic [SLOT_W-1:0] job_slot_q;
  logic closed_valid_q;
  logic [SLOT_W-1:0] closed_slot_q;
  logic [GSIZE_W-1:0] job_group_size_q;
  logic [SUBC_W-1:0] job_subcarriers_q;
  logic [BEAT_W-1:0] beat_q;
  logic [ACC_W-1:0] first_subcarrier_q;
  logic group_last_q;
  logic drop_q;

  // decisions
  logic slot_match;
  logic closed_match;
  logic switch_job;
  logic job_start;
  logic in_job;
  logic drop_beat;
  logic send_beat;
  logic [BEAT_W-1:0] beat_now;
  logic [GSIZE_W-1:0] group_size_now;
  logic [SUBC_W-1:0] subcarriers_now;
  logic [ACC_W-1:0] first_subcarrier_now;
  logic last_by_count;
  logic group_last_now;
  logic group_end;
  logic job_close;
  logic missing_tlast;

  // started jobs not yet taken by the ingest
  job_entry_t queue_push;
  job_entry_t queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push_ready;
  logic queue_pop_valid;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_last_group = port_frame_user[NOISE_W];
  assign beat_slot = port_frame_user[CHAN_USER_W-1-:SLOT_W];

  assign slot_match = (beat_slot == job_slot_q);
  assign closed_match = closed_valid_q && (beat_slot == closed_slot_q);

  // the ingest's framing rules, applied to each beat as the port accepts it. Any change to
  // the ingest's job framing must be made here too, and the checker's slot match at every
  // ingest job start catches a difference.
  assign switch_job = port_frame_valid && job_open_q && !slot_match;
  assign job_start = switch_job || (port_frame_valid && !job_open_q && !closed_match);
  assign in_job = port_frame_valid && job_open_q && slot_match;
  assign drop_beat = in_job && drop_q;
  assign send_beat = job_start || (in_job && !drop_q);

  assign beat_now = job_start ? '0 : beat_q;
  assign group_size_now = job_start ? regs_frame_cfg.group_size : job_group_size_q;
  assign subcarriers_now = job_start ? regs_frame_cfg.subcarriers : job_subcarriers_q;
  assign first_subcarrier_now = job_start ? '0 : first_subcarrier_q;
  assign last_by_count = (first_subcarrier_now + ACC_W'(group_size_now)) >= ACC_W'(subcarriers_now);
  assign group_last_now = (beat_now == '0) ? (beat_last_group || last_by_count) : group_last_q;

  assign group_end = send_beat && (port_frame_last || (beat_now == FINAL_BEAT));
  assign job_close = group_end && group_last_now;
  assign missing_tlast = send_beat && !port_frame_last && (beat_now == FINAL_BEAT);

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      job_slot_q <= '0;
      job_group_size_q <= '0;
      job_subcarriers_q <= '0;
    end else if (job_start) begin
      job_open_q <= !job_close;
      job_slot_q <= beat_slot;
      job_group_size_q <= regs_frame_cfg.group_size;
      job_subcarriers_q <= regs_frame_cfg.subcarriers;
    end else if (job_close) begin
      job_open_q <= 1'b0;
    end
  end

  // a slot change closes the open job, and the beat that caused it can close its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= 1'b0;
      closed_slot_q  <= '0;
    end else if (job_close) begin
      closed_valid_q <= 1'b1;
      closed_slot_q  <= beat_slot;
    end else if (switch_job) begin
      closed_valid_q <= 1'b1;
      closed_slot_q  <= job_slot_q;
    end
  end

  // beat and group position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      first_subcarrier_q <= '0;
      group_last_q <= 1'b0;
    end else if (send_beat) begin
      beat_q <= group_end ? '0 : beat_now + BEAT_W'(1);
      first_subcarrier_q <= group_end ? first_subcarrier_now + ACC_W'(group_size_now) :
          first_subcarrier_now;
      group_last_q <= group_last_now;
    end
  end

  // drop up to the next tlast after a beat 31 without it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (job_close) begin
      drop_q <= 1'b0;
    end else if (missing_tlast) begin
      drop_q <= 1'b1;
    end else if (job_start || (drop_beat && port_frame_last)) begin
      drop_q <= 1'b0;
    end
  end

  assign frame_regs_job_start = job_start;
  assign frame_regs_slot = beat_slot;

  // at most one started job per beat held in the s_chan stage, so two entries never fill
  assign queue_push = '{cfg: regs_frame_cfg, job_id: regs_frame_job_id, slot: beat_slot};

  anp_fifo #(
      .WIDTH($bits(job_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_job_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_start),
      .push_ready(queue_push_ready),
      .push_data (queue_push),
      .pop_valid (queue_pop_valid),
      .pop_ready (ingest_frame_job_start),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  assign frame_ingest_cfg = queue_head.cfg;
  assign frame_ingest_job_id = queue_head.job_id;

endmodule
