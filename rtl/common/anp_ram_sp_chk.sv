module anp_ram_sp_chk #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [     WIDTH-1:0] wdata,
    input logic [     WIDTH-1:0] rdata
);

  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

  a_controls_known :
  assert property (@(posedge clk) en |-> !$isunknown(we) && !$isunknown(addr));

  a_write_known :
  assert property (@(posedge clk) en && we |-> !$isunknown(wdata));

  // rdata moves only after a read
  a_rdata_held :
  assert property (@(posedge clk) !en |=> $stable(rdata));

endmodule
