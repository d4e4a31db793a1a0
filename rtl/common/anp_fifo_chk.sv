module anp_fifo_chk #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    // push_data is checked by the testbench scoreboard
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      WIDTH-1:0] push_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;
  logic reset_free_q;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // low at the first edge after a reset, also after a pulse that fell between two edges.
  // In Verilator disable iff acts only at the clock, so an attempt that spans such a pulse
  // is ended by this flop instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_free_q <= 1'b0;
    end else begin
      reset_free_q <= 1'b1;
    end
  end

  // disable iff samples the reset as a plain condition, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH) |-> !push);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 !reset_free_q || (count == $past(
      count
  ) + COUNT_WIDTH'($past(
      push
  )) - COUNT_WIDTH'($past(
      pop
  ))));

  // flags
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != COUNT_WIDTH'(DEPTH)));

  a_valid_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  // output held under backpressure
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> !reset_free_q || (pop_valid && $stable(
      pop_data
  )));

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |-> count == '0);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH) && pop && push_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
