module anp_chan_ingest_frame_chk
  import anp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              port_frame_valid,
    input logic              frame_regs_job_start,
    input logic              ingest_frame_job_start,
    input logic [SLOT_W-1:0] ingest_frame_slot,
    input logic              queue_pop_valid,
    input logic [       1:0] queue_count,
    input logic [SLOT_W-1:0] queue_slot
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_controls_known :
  assert property (!$isunknown({frame_regs_job_start, queue_pop_valid}));

  a_start_with_beat :
  assert property (frame_regs_job_start |-> port_frame_valid);

  // every job that starts at the port is taken by the ingest in the same order
  a_queue_room :
  assert property (frame_regs_job_start |-> queue_count < 2'd2);

  a_ingest_start_queued :
  assert property (ingest_frame_job_start |-> queue_pop_valid);

  a_ingest_start_slot :
  assert property (ingest_frame_job_start |-> queue_slot == ingest_frame_slot);

  c_two_waiting :
  cover property (queue_count == 2'd2);

endmodule
