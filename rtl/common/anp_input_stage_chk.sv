module anp_input_stage_chk #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 2,
    parameter  bit SPACED  = 1'b0,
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
    input logic [COUNT_W-1:0] count
);

  logic chk_rst_n;
  logic in_fire;
  logic out_fire;
  logic [COUNT_W:0] held_q;
  logic [COUNT_W:0] held_next;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  assign in_fire   = in_valid && in_ready;
  assign out_fire  = out_valid && out_ready;
  assign held_next = held_q + (COUNT_W + 1)'(in_fire) - (COUNT_W + 1)'(out_fire);

  // beats held, counted from the ports alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  // ready low through reset and at the first edge after it
  a_ready_in_reset :
  assert property (@(posedge clk) !chk_rst_n |-> !in_ready);

  // ready from enable and the room left after the transfers of the cycle before
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!chk_rst_n) in_ready == $past(
      enable && (held_next < (COUNT_W + 1)'(DEPTH)) && !(SPACED && in_fire)
  ));

  if (SPACED) begin : g_spaced
    a_take_spacing :
    assert property (@(posedge clk) disable iff (!chk_rst_n) in_fire |=> !in_fire);
  end

  if (SPACED && DEPTH > 1) begin : g_spaced_two
    c_spaced_two_held :
    cover property (@(posedge clk) disable iff (!chk_rst_n) held_q == (COUNT_W + 1)'(2));
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      in_fire |-> held_q < (COUNT_W + 1)'(DEPTH));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!chk_rst_n) held_q == (COUNT_W + 1)'(count));

  // upstream holds an offer until it is taken
  a_in_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!chk_rst_n) held_q == (COUNT_W + 1)'(DEPTH));

  // a beat taken in the cycle after a full stage hands one over
  c_take_after_full :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      held_q == (COUNT_W + 1)'(DEPTH) && out_fire ##1 in_fire);

endmodule
