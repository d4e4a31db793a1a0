module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  anp_ram_model #(
      .WIDTH(64),
      .DEPTH(128)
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
