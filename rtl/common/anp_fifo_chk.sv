module anp_fifo_chk #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic chk_rst_n;
  logic push;
  logic pop;
  logic [COUNT_WIDTH:0] entries_q;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // entries held, counted from the handshakes alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
    end else begin
      entries_q <= entries_q + (COUNT_WIDTH + 1)'(push) - (COUNT_WIDTH + 1)'(pop);
    end
  end

  // occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!chk_rst_n) count <= COUNT_WIDTH'(DEPTH));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!chk_rst_n) entries_q == (COUNT_WIDTH + 1)'(count));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      push |-> entries_q < (COUNT_WIDTH + 1)'(DEPTH));

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pop |-> entries_q != '0);

  // a refused push is held. The users in the block never look at push_ready, so for them any
  // refusal fails here, because the entry would be lost
  a_push_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      push_valid && !push_ready |=> push_valid && $stable(
      push_data
  ));

  // flags
  a_ready_full :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      push_ready == (count != COUNT_WIDTH'(DEPTH)));

  a_valid_empty :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pop_valid == (count != '0));

  // output held under backpressure
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ));

  a_reset_empty :
  assert property (@(posedge clk) !chk_rst_n |-> count == '0);

  c_full :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      count == COUNT_WIDTH'(DEPTH) && pop && push_valid);

endmodule
