module anp_chan_ingest_chk
  import anp_pkg::*;
#(
    parameter  int LAYERS_MAX  = LAYERS_MAX_DEF,
    localparam int QR_BEAT_W   = $clog2(NUM_ANT * NUM_LAYERS_MAX),
    localparam int GROUP_BEATS = beats_per_group(LAYERS_MAX),
    localparam int BEAT_W      = $clog2(GROUP_BEATS)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [CHAN_DATA_W-1:0] s_chan_tdata,
    input logic        [    NOISE_W-1:0] s_chan_noise,
    input logic        [     SLOT_W-1:0] s_chan_slot,
    input logic                          s_chan_tvalid,
    input logic                          s_chan_tready,
    input chan_mark_t                    frame_ingest_mark,
    input cfg_t                          frame_ingest_cfg,
    input logic        [   JOB_ID_W-1:0] frame_ingest_job_id,
    input logic                          regs_ingest_enable,
    input logic                          ingest_chan_enable,
    input logic                          ingest_regs_frame_err,
    input bank_state_e [  NUM_BANKS-1:0] store_bank_state,
    input logic                          ingest_store_start,
    input logic                          ingest_store_start_bank,
    input desc_t                         ingest_store_desc,
    input logic                          ingest_store_close,
    input logic                          ingest_store_close_bank,
    input logic        [   GCOUNT_W-1:0] ingest_store_groups,
    input logic                          ingest_qr_valid,
    input logic                          qr_ingest_ready,
    input cplx16_t                       ingest_qr_data,
    input logic        [  QR_BEAT_W-1:0] ingest_qr_beat,
    input logic        [    NOISE_W-1:0] ingest_qr_noise,
    input mtag_t                         ingest_qr_tag,
    input logic                          job_open_q,
    input logic        [     BEAT_W-1:0] beat_q,
    input logic                          group_last_q,
    input logic                          next_free,
    input logic                          out_room
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  logic [QR_BEAT_W-1:0] expected_beat_q;
  mtag_t previous_tag_q;
  logic qr_fire;
  logic beat_fire;
  logic [SLOT_W-1:0] beat_slot;
  logic started_q;
  logic [SLOT_W-1:0] job_slot_q;

  assign qr_fire   = ingest_qr_valid && qr_ingest_ready;
  assign beat_fire = s_chan_tvalid && s_chan_tready;
  assign beat_slot = s_chan_slot;

  // slot of the job started last, open or closed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      job_slot_q <= '0;
    end else if (ingest_store_start) begin
      started_q  <= 1'b1;
      job_slot_q <= ingest_store_desc.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_beat_q <= '0;
      previous_tag_q  <= '0;
    end else if (qr_fire) begin
      expected_beat_q <= (ingest_qr_beat == QR_BEAT_W'(GROUP_BEATS - 1)) ? '0 :
          ingest_qr_beat + 1'b1;
      previous_tag_q <= ingest_qr_tag;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!chk_rst_n);

  // known outputs
  a_controls_known :
  assert property (!$isunknown(
      {
        s_chan_tready,
        ingest_qr_valid,
        ingest_regs_frame_err,
        ingest_store_start,
        ingest_store_close
      }
  ));

  a_qr_payload_known :
  assert property (ingest_qr_valid |-> !$isunknown(
      {ingest_qr_data, ingest_qr_beat, ingest_qr_noise, ingest_qr_tag}
  ));

  a_messages_known :
  assert property (ingest_store_start |-> !$isunknown(
      {ingest_store_start_bank, ingest_store_desc}
  ));

  a_close_known :
  assert property (ingest_store_close |-> !$isunknown(
      {ingest_store_close_bank, ingest_store_groups}
  ));

  // qr handshake
  a_qr_hold :
  assert property (ingest_qr_valid && !qr_ingest_ready |=> ingest_qr_valid && $stable(
      {ingest_qr_data, ingest_qr_beat, ingest_qr_noise, ingest_qr_tag}
  ));

  if (GROUP_BEATS < (1 << QR_BEAT_W)) begin : g_beat_range
    a_qr_beat_range :
    assert property (ingest_qr_valid |-> ingest_qr_beat < QR_BEAT_W'(GROUP_BEATS));
  end

  a_qr_beat_order :
  assert property (qr_fire |-> ingest_qr_beat == expected_beat_q);

  a_qr_group_steady :
  assert property (qr_fire && ingest_qr_beat != '0 |-> ingest_qr_tag == previous_tag_q);

  // job start and close
  a_ready_needs_enable :
  assert property (!regs_ingest_enable |-> !s_chan_tready);

  a_stage_needs_enable :
  assert property (ingest_chan_enable |-> regs_ingest_enable);

  // with the stage enabled, a beat waits only for room toward the qr unit, a slot change
  // or the bank of a new job
  a_stage_enable_takes :
  assert property (ingest_chan_enable && s_chan_tvalid && !s_chan_tready |->
      !frame_ingest_mark.drop && (!out_room || (frame_ingest_mark.start && (job_open_q || !next_free))));

  // a beat that the framing rules drop is taken whatever the bank states
  a_drop_without_bank :
  assert property (ingest_chan_enable && s_chan_tvalid && frame_ingest_mark.drop |-> s_chan_tready);

  // the port's framing agrees with the ingest's job state
  a_mark_one_kind :
  assert property (s_chan_tvalid |-> !(frame_ingest_mark.start && frame_ingest_mark.drop));

  a_start_when_idle :
  assert property (beat_fire && frame_ingest_mark.start |-> !job_open_q &&
      (!started_q || beat_slot != job_slot_q));

  a_continue_in_job :
  assert property (s_chan_tvalid && !frame_ingest_mark.start && !frame_ingest_mark.drop |->
      job_open_q && beat_slot == job_slot_q);

  a_drop_own_slot :
  assert property (beat_fire && frame_ingest_mark.drop |-> started_q && beat_slot == job_slot_q
      && (!job_open_q || beat_q == '0));

  a_last_group_steady :
  assert property (beat_fire && !frame_ingest_mark.drop && !frame_ingest_mark.start &&
      beat_q != '0 |-> frame_ingest_mark.last_group == group_last_q);

  a_early_end_in_group :
  assert property (beat_fire && !frame_ingest_mark.drop && frame_ingest_mark.early_end |->
      beat_q != BEAT_W'(GROUP_BEATS - 1));

  a_start_with_beat :
  assert property (ingest_store_start |-> beat_fire && frame_ingest_mark.start);

  a_start_on_free :
  assert property (ingest_store_start |-> store_bank_state[ingest_store_start_bank] == BANK_FREE);

  a_start_desc :
  assert property (ingest_store_start |-> ingest_store_desc == desc_t
'{cfg: frame_ingest_cfg, job_id: frame_ingest_job_id, slot: beat_slot}
  );

  a_close_groups :
  assert property (ingest_store_close |-> ingest_store_groups != '0);

  c_final_beat :
  cover property (qr_fire && ingest_qr_beat == QR_BEAT_W'(GROUP_BEATS - 1));

endmodule
