module anp_input_stage_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 2,
    parameter  int HELD_W  = WIDTH,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic               in_valid,
    input logic               in_ready,
    input logic [ HELD_W-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] count_next
);

  logic in_fire;
  logic out_fire;
  logic [COUNT_W:0] held_q;
  logic reset_free_q;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // beats held, counted from the ports alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (COUNT_W + 1)'(in_fire) - (COUNT_W + 1)'(out_fire);
    end
  end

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

  // ready low through reset and the first cycle after it
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && !reset_free_q |-> !in_ready);

  // ready is the registered room and enable of the cycle before
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) reset_free_q |-> in_ready == $past(
      enable && (count_next < COUNT_W'(DEPTH))
  ));

  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !in_ready);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> count < COUNT_W'(DEPTH));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) held_q == (COUNT_W + 1)'(count));

  // upstream holds an offer until it is taken
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> !reset_free_q || (in_valid && $stable(
      in_data
  )));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> !reset_free_q || (out_valid && $stable(
      out_data
  )));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH));

  c_take_while_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_fire && out_fire);
  /* verilator lint_on SYNCASYNCNET */

endmodule
