module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  anp_ram_model #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_model (
      .write_clk (clk),
      .write_en  (ce_in && we_in),
      .write_addr(addr_in),
      .write_data(wd_in),
      .write_mask('1),
      .read_clk  (clk),
      .read_en   (ce_in),
      .read_addr (addr_in),
      .read_data (rd_out)
  );

endmodule
