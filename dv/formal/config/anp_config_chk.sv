module anp_config_chk
  import anp_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ingest_store_start,
    input logic                        ingest_store_start_bank,
    input desc_t                       ingest_store_desc,
    input logic                        ingest_store_close,
    input logic                        ingest_store_close_bank,
    input logic                        qr_store_valid,
    input logic                        qr_store_bank,
    input logic                        rot_store_start,
    input logic                        rot_store_start_bank,
    input logic                        rot_store_free,
    input logic                        rot_store_free_bank,
    input logic                        rot_store_rd_valid,
    input logic                        rot_store_rd_bank,
    input bank_state_e [NUM_BANKS-1:0] store_bank_state,
    input desc_t       [NUM_BANKS-1:0] store_bank_desc,
    input desc_t                       rot_job_desc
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

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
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
