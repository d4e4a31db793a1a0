module anp_ram_1r1w_chk #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  write_en,
    input logic [ADDR_WIDTH-1:0] write_addr,
    input logic [     WIDTH-1:0] write_data,
    input logic                  read_en,
    input logic [ADDR_WIDTH-1:0] read_addr,
    input logic [     WIDTH-1:0] read_data
);

  a_write_range :
  assert property (@(posedge clk) write_en |-> 32'(write_addr) < DEPTH);

  a_read_range :
  assert property (@(posedge clk) read_en |-> 32'(read_addr) < DEPTH);

  a_write_known :
  assert property (@(posedge clk) write_en |-> !$isunknown(write_addr) && !$isunknown(write_data));

  a_read_known :
  assert property (@(posedge clk) read_en |-> !$isunknown(read_addr));

  // read_data moves only after a read
  a_read_held :
  assert property (@(posedge clk) !read_en |=> $stable(read_data));

endmodule
