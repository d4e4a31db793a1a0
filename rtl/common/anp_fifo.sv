module anp_fifo #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    localparam int PTR_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   pop_valid,
    input  logic                   pop_ready,
    output logic [      WIDTH-1:0] pop_data,
    output logic [COUNT_WIDTH-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready = (count_q != COUNT_WIDTH'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = count_q;

  // storage in flops, so that wide queues never become an inferred memory
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && (write_ptr_q == PTR_WIDTH'(index))) begin
        entry_q[index] <= push_data;
      end
    end
  end

  // read select
  always_comb begin
    pop_data = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (read_ptr_q == PTR_WIDTH'(index)) begin
        pop_data = entry_q[index];
      end
    end
  end

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= (write_ptr_q == PTR_WIDTH'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= (read_ptr_q == PTR_WIDTH'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
