module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  anp_ram_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .write_clk (wclk),
      .write_en  (wen_in),
      .write_addr(waddr_in),
      .write_data(wdata_in),
      .write_mask(wmask_in),
      .read_clk  (rclk),
      .read_en   (ren_in),
      .read_addr (raddr_in),
      .read_data (rdata_out)
  );

endmodule
