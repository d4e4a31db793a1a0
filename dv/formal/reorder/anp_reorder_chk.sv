module anp_reorder_chk #(
    parameter int NUM_LANES = 2,
    parameter int TAG_W = 3,
    parameter int COUNT_W = 4,
    parameter int AHEAD = 6,
    parameter int BOUND = 20
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 accept,
    input logic [    TAG_W-1:0] accept_seq_q,
    input logic                 disp_pack_valid,
    input logic                 pack_disp_ready,
    input logic [    TAG_W-1:0] out_tag,
    input logic [    TAG_W-1:0] release_seq_q,
    input logic [  COUNT_W-1:0] outstanding_q,
    input logic [NUM_LANES-1:0] lane_overflow
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures;

  initial failures = 0;

  // order and count
  a_order :
  assert property (disp_pack_valid |-> out_tag == release_seq_q)
  else failures++;

  a_no_extra :
  assert property (disp_pack_valid |-> outstanding_q != '0)
  else failures++;

  a_outstanding_bounded :
  assert property (32'(outstanding_q) <= AHEAD)
  else failures++;

  a_lane_room :
  assert property (lane_overflow == '0)
  else failures++;

  a_pack_stable :
  assert property (disp_pack_valid && !pack_disp_ready |=> disp_pack_valid && $stable(out_tag))
  else failures++;

  // every accepted vector leaves once, in time
  property p_latency;
    logic [TAG_W-1:0] tag;
    (accept,
    tag = accept_seq_q
    ) |-> ##[1:BOUND] (disp_pack_valid && pack_disp_ready && out_tag == tag);
  endproperty

  a_latency :
  assert property (p_latency)
  else failures++;

  c_full :
  cover property (32'(outstanding_q) == AHEAD);

endmodule
