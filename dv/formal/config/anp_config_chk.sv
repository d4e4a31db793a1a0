module anp_config_chk
  import anp_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      ingest_job_open,
    input logic                                      ingest_job_bank,
    input logic        [  GROUP_W-1:0]               ingest_group_count,
    input logic        [          4:0]               ingest_beat,
    input logic                                      ingest_pad,
    input logic                                      ingest_switch,
    input logic                                      ingest_group_end,
    input logic                                      ingest_group_bank,
    input logic                                      skid_out_valid,
    input logic                                      skid_held,
    input logic                                      ingest_store_start,
    input logic                                      ingest_store_start_bank,
    input desc_t                                     ingest_store_desc,
    input logic                                      ingest_store_close,
    input logic                                      ingest_store_close_bank,
    input logic        [ GCOUNT_W-1:0]               ingest_store_groups,
    input logic                                      qr_group_done,
    input logic        [          1:0]               qr_count,
    input mtag_t                                     ingest_qr_tag,
    input logic                                      qr_store_valid,
    input logic                                      qr_store_bank,
    input logic                                      rot_store_start,
    input logic                                      rot_store_start_bank,
    input logic                                      rot_store_free,
    input logic                                      rot_store_free_bank,
    input logic                                      rot_store_rd_valid,
    input logic                                      rot_store_rd_bank,
    input logic                                      rot_job_open,
    input logic                                      rot_job_bank,
    input bank_state_e [NUM_BANKS-1:0]               store_bank_state,
    input desc_t       [NUM_BANKS-1:0]               store_bank_desc,
    input logic        [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count,
    input logic        [NUM_BANKS-1:0]               store_bank_closed,
    input logic        [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_groups,
    input desc_t                                     rot_job_desc
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures;

  initial failures = 0;

  // ownership
  a_start_on_free :
  assert property (ingest_store_start |-> store_bank_state[ingest_store_start_bank] == BANK_FREE)
  else failures++;

  a_write_on_fill :
  assert property (qr_store_valid |-> store_bank_state[qr_store_bank] == BANK_FILL)
  else failures++;

  a_close_on_fill :
  assert property (ingest_store_close |-> store_bank_state[ingest_store_close_bank] == BANK_FILL)
  else failures++;

  a_read_on_read :
  assert property (rot_store_rd_valid |-> store_bank_state[rot_store_rd_bank] == BANK_READ)
  else failures++;

  a_rot_start_on_ready :
  assert property (rot_store_start |-> store_bank_state[rot_store_start_bank] == BANK_READY)
  else failures++;

  a_free_owned :
  assert property (rot_store_free |->
      store_bank_state[rot_store_free_bank] inside {BANK_READY, BANK_READ})
  else failures++;

  // jobs alternate between the banks on both sides
  a_start_alternates :
  assert property (ingest_store_start ##1 ingest_store_start [->1] |->
      ingest_store_start_bank != $past(
      ingest_store_start_bank, 1, ingest_store_start
  ))
  else failures++;

  logic rot_step;
  logic rot_step_bank;
  logic rot_open_past_q;
  logic rot_closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_open_past_q <= 1'b0;
    end else begin
      rot_open_past_q <= rot_job_open;
    end
  end

  assign rot_closing = rot_open_past_q && !rot_job_open;

  assign rot_step = rot_store_start
      || rot_store_free && store_bank_state[rot_store_free_bank] == BANK_READY;
  assign rot_step_bank = rot_store_start ? rot_store_start_bank : rot_store_free_bank;

  a_rot_start_alternates :
  assert property (rot_step ##1 rot_step [-> 1] |-> rot_step_bank != $past(
      rot_step_bank, 1, rot_step
  ))
  else failures++;

  // ingest and qr queue
  a_qr_queue :
  assert property (qr_count <= 2'd2)
  else failures++;

  a_skid_order :
  assert property (skid_held |-> skid_out_valid)
  else failures++;

  a_ingest_idle :
  assert property (!ingest_job_open |-> ingest_beat == '0 && ingest_group_count == '0)
  else failures++;

  a_ingest_pad :
  assert property (ingest_pad |-> ingest_job_open && ingest_beat != '0)
  else failures++;

  a_ingest_switch :
  assert property (ingest_switch |-> ingest_pad)
  else failures++;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic ingest_here;
    logic close_here;
    logic rot_here;
    logic [GCOUNT_W-1:0] taken_q;
    logic [GCOUNT_W-1:0] unwritten_q;
    logic [GCOUNT_W-1:0] sent_q;
    logic rot_ended_q;

    assign ingest_here = ingest_job_open && ingest_job_bank == bank[0];
    assign close_here = ingest_store_close && ingest_store_close_bank == bank[0];
    assign rot_here = rot_job_open && rot_job_bank == bank[0];

    // groups taken by the qr unit since the job start, and those not yet written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q <= '0;
        unwritten_q <= '0;
      end else begin
        if (ingest_store_start && ingest_store_start_bank == bank[0]) begin
          taken_q <= '0;
        end else if (qr_group_done && ingest_qr_tag.bank == bank[0]) begin
          taken_q <= taken_q + 1'b1;
        end
        unwritten_q <= unwritten_q + GCOUNT_W'(qr_group_done && ingest_qr_tag.bank == bank[0])
            - GCOUNT_W'(qr_store_valid && qr_store_bank == bank[0]);
      end
    end

    // group ends the ingest has sent for the job of the bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q <= '0;
      end else if (ingest_store_start && ingest_store_start_bank == bank[0]) begin
        sent_q <= '0;
      end else if (ingest_group_end && ingest_group_bank == bank[0]) begin
        sent_q <= sent_q + 1'b1;
      end
    end

    // the rotation job of the bank has ended and its last vector is still on the way
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rot_ended_q <= 1'b0;
      end else if (rot_store_free && rot_store_free_bank == bank[0]) begin
        rot_ended_q <= 1'b0;
      end else if (rot_closing && rot_job_bank == bank[0]) begin
        rot_ended_q <= 1'b1;
      end
    end

    // hand-over of the fill side
    a_ingest_owns_fill :
    assert property (ingest_here |->
        store_bank_state[bank] == BANK_FILL && !store_bank_closed[bank] && !close_here)
    else failures++;

    a_fill_has_owner :
    assert property (store_bank_state[bank] == BANK_FILL && !store_bank_closed[bank] |->
        ingest_here || close_here)
    else failures++;

    a_unwritten_on_fill :
    assert property (unwritten_q != '0 |-> store_bank_state[bank] == BANK_FILL)
    else failures++;

    a_written_count :
    assert property (store_bank_state[bank] == BANK_FILL |->
        store_bank_count[bank] + unwritten_q == taken_q)
    else failures++;

    a_sent_in_job :
    assert property (ingest_here |-> sent_q == GCOUNT_W'(ingest_group_count))
    else failures++;

    a_sent_at_close :
    assert property (close_here |-> sent_q == ingest_store_groups)
    else failures++;

    a_sent_closed :
    assert property (store_bank_state[bank] == BANK_FILL && store_bank_closed[bank] |->
        sent_q == store_bank_groups[bank])
    else failures++;

    a_sent_taken :
    assert property (store_bank_state[bank] == BANK_FILL |-> sent_q - taken_q <= GCOUNT_W'(2))
    else failures++;

    a_ready_complete :
    assert property (store_bank_state[bank] == BANK_FILL ##1 store_bank_state[bank] == BANK_READY
        |-> $past(
        sent_q == taken_q && unwritten_q == '0
    ))
    else failures++;

    // hand-over of the read side
    a_rot_owns_read :
    assert property (rot_here |-> store_bank_state[bank] == BANK_READ && !rot_ended_q)
    else failures++;

    a_read_has_owner :
    assert property (store_bank_state[bank] == BANK_READ |->
        rot_here || rot_ended_q || rot_closing && rot_job_bank == bank[0])
    else failures++;

    a_free_after_end :
    assert property (rot_store_free && rot_store_free_bank == bank[0]
        && store_bank_state[bank] == BANK_READ |-> rot_ended_q
        || rot_closing && rot_job_bank == bank[0])
    else failures++;

    // the descriptor of a job start stays until the bank is free again
    property p_desc_held;
      desc_t desc;
      (ingest_store_start && ingest_store_start_bank == bank[0],
      desc = ingest_store_desc
      ) |=> (store_bank_desc[bank] == desc) until (store_bank_state[bank] == BANK_FREE);
    endproperty

    a_desc_held :
    assert property (p_desc_held)
    else failures++;

    // the rotation starts with the descriptor of its job start, unless it discards the bank
    property p_rot_desc;
      desc_t desc;
      (ingest_store_start && ingest_store_start_bank == bank[0],
      desc = ingest_store_desc
      ) |=> (rot_store_start && rot_store_start_bank == bank[0] || rot_store_free &&
             rot_store_free_bank == bank[0]) [-> 1] |-> (rot_store_start |=> rot_job_desc == desc);
    endproperty

    a_rot_desc :
    assert property (p_rot_desc)
    else failures++;

    a_step :
    assert property (store_bank_state[bank] != $past(
        store_bank_state[bank]
    ) |-> ($past(
        store_bank_state[bank]
    ) == BANK_FREE && store_bank_state[bank] == BANK_FILL) || ($past(
        store_bank_state[bank]
    ) == BANK_FILL && store_bank_state[bank] == BANK_READY) || ($past(
        store_bank_state[bank]
    ) == BANK_READY && store_bank_state[bank] inside {BANK_READ, BANK_FREE}) || ($past(
        store_bank_state[bank]
    ) == BANK_READ && store_bank_state[bank] == BANK_FREE))
    else failures++;
  end

endmodule
