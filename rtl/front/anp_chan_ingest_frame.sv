module anp_chan_ingest_frame
  import anp_pkg::*;
#(
    parameter int LAYERS_MAX = LAYERS_MAX_DEF
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     port_frame_valid,
    input  logic                     port_frame_last_group,
    input  logic       [ SLOT_W-1:0] port_frame_slot,
    input  logic                     port_frame_last,
    input  logic       [GSIZE_W-1:0] regs_frame_group_size,
    input  logic       [ SUBC_W-1:0] regs_frame_subcarriers,
    output logic                     frame_regs_job_start,
    output logic       [ SLOT_W-1:0] frame_regs_slot,
    output chan_mark_t               frame_ingest_mark
);

  localparam int GROUP_BEATS = beats_per_group(LAYERS_MAX);
  localparam int BEAT_W = $clog2(GROUP_BEATS);
  localparam logic [BEAT_W-1:0] FINAL_BEAT = BEAT_W'(GROUP_BEATS - 1);
  localparam int ACC_W = SUBC_W + 1;

  // beat fields
  logic beat_last_group;
  logic [SLOT_W-1:0] beat_slot;

  // job framing state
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

  // decisions on the offered beat
  logic slot_match;
  logic closed_match;
  logic switch_job;
  logic job_start;
  logic in_job;
  logic stale_beat;
  logic drop_beat;
  logic send_beat;
  logic [BEAT_W-1:0] beat_now;
  logic [GSIZE_W-1:0] group_size_now;
  logic [ACC_W-1:0] first_subcarrier_now;
  logic start_last_by_count;
  logic open_last_by_count;
  logic last_by_count;
  logic group_last_now;
  logic group_end;
  logic job_close;
  logic early_tlast;
  logic missing_tlast;
  logic flag_mismatch;

  if ((LAYERS_MAX != 4) && (LAYERS_MAX != 8)) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  assign beat_last_group = port_frame_last_group;
  assign beat_slot = port_frame_slot;

  assign slot_match = (beat_slot == job_slot_q);
  assign closed_match = closed_valid_q && (beat_slot == closed_slot_q);

  // job framing
  assign switch_job = job_open_q && !slot_match;
  assign job_start = switch_job || (!job_open_q && !closed_match);
  assign in_job = job_open_q && slot_match;
  assign stale_beat = !job_open_q && closed_match;
  assign drop_beat = stale_beat || (in_job && drop_q);
  assign send_beat = job_start || (in_job && !drop_q);

  // the count test of an open job reads only flops, so that the port's slot compare
  // selects between two finished results
  assign beat_now = job_start ? '0 : beat_q;
  assign group_size_now = job_start ? regs_frame_group_size : job_group_size_q;
  assign first_subcarrier_now = job_start ? '0 : first_subcarrier_q;
  assign start_last_by_count = ACC_W'(regs_frame_group_size) >= ACC_W'(regs_frame_subcarriers);
  assign open_last_by_count =
      (first_subcarrier_q + ACC_W'(job_group_size_q)) >= ACC_W'(job_subcarriers_q);
  assign last_by_count = job_start ? start_last_by_count : open_last_by_count;
  assign group_last_now = (beat_now == '0) ? (beat_last_group || last_by_count) : group_last_q;

  assign group_end = send_beat && (port_frame_last || (beat_now == FINAL_BEAT));
  assign job_close = group_end && group_last_now;

  // framing errors
  assign early_tlast = send_beat && port_frame_last && (beat_now != FINAL_BEAT);
  assign missing_tlast = send_beat && !port_frame_last && (beat_now == FINAL_BEAT);
  assign flag_mismatch = send_beat && (beat_now == '0) && (beat_last_group != last_by_count);

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      job_slot_q <= '0;
      job_group_size_q <= '0;
      job_subcarriers_q <= '0;
    end else if (port_frame_valid && job_start) begin
      job_open_q <= !job_close;
      job_slot_q <= beat_slot;
      job_group_size_q <= regs_frame_group_size;
      job_subcarriers_q <= regs_frame_subcarriers;
    end else if (port_frame_valid && job_close) begin
      job_open_q <= 1'b0;
    end
  end

  // a slot change closes the open job, and the beat that caused it can close its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= 1'b0;
      closed_slot_q  <= '0;
    end else if (port_frame_valid && job_close) begin
      closed_valid_q <= 1'b1;
      closed_slot_q  <= beat_slot;
    end else if (port_frame_valid && switch_job) begin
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
    end else if (port_frame_valid && send_beat) begin
      beat_q <= group_end ? '0 : beat_now + BEAT_W'(1);
      first_subcarrier_q <= group_end ? first_subcarrier_now + ACC_W'(group_size_now) :
          first_subcarrier_now;
      group_last_q <= group_last_now;
    end
  end

  // drop up to the next tlast after a final beat without it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (port_frame_valid) begin
      if (job_close) begin
        drop_q <= 1'b0;
      end else if (missing_tlast) begin
        drop_q <= 1'b1;
      end else if (job_start || (in_job && drop_q && port_frame_last)) begin
        drop_q <= 1'b0;
      end
    end
  end

  // decisions
  assign frame_regs_job_start = port_frame_valid && job_start;
  assign frame_regs_slot = beat_slot;

  assign frame_ingest_mark = '{
          start: job_start,
          drop: drop_beat,
          last_group: group_last_now,
          early_end: early_tlast,
          error: early_tlast || missing_tlast || flag_mismatch || stale_beat
      };

endmodule
