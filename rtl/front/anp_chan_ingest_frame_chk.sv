module anp_chan_ingest_frame_chk
  import anp_pkg::*;
#(
    parameter  int LAYERS_MAX = LAYERS_MAX_DEF,
    localparam int BEAT_W     = $clog2(beats_per_group(LAYERS_MAX))
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    port_frame_valid,
    input logic                    port_frame_last,
    input logic                    frame_regs_job_start,
    input chan_mark_t              frame_ingest_mark,
    input logic                    job_open_q,
    input logic                    drop_q,
    input logic       [BEAT_W-1:0] beat_q
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!chk_rst_n); a_controls_known :
  assert property (!$isunknown(frame_regs_job_start));

  a_mark_known :
  assert property (port_frame_valid |-> !$isunknown(frame_ingest_mark));

  a_start_with_beat :
  assert property (frame_regs_job_start |-> port_frame_valid && frame_ingest_mark.start);

  // a beat either starts a job, continues the open one or is dropped
  a_mark_one_kind :
  assert property (!(frame_ingest_mark.start && frame_ingest_mark.drop));

  a_dropped_quietly :
  assert property (frame_ingest_mark.drop |-> !frame_ingest_mark.early_end);

  a_drop_at_group_start :
  assert property (drop_q |-> job_open_q && beat_q == '0);

  c_switch :
  cover property (port_frame_valid && frame_ingest_mark.start && job_open_q);

  c_switch_while_dropping :
  cover property (port_frame_valid && frame_ingest_mark.start && drop_q);

  c_stale :
  cover property (port_frame_valid && frame_ingest_mark.drop && !job_open_q);

  c_early_end :
  cover property (port_frame_valid && frame_ingest_mark.early_end);

endmodule
