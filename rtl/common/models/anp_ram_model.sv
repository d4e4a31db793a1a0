module anp_ram_model #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  write_clk,
    input  logic                  write_en,
    input  logic [ADDR_WIDTH-1:0] write_addr,
    input  logic [     WIDTH-1:0] write_data,
    input  logic [     WIDTH-1:0] write_mask,
    input  logic                  read_clk,
    input  logic                  read_en,
    input  logic [ADDR_WIDTH-1:0] read_addr,
    output logic [     WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge write_clk) begin
    if (write_en) begin
      mem[write_addr] <= (mem[write_addr] & ~write_mask) | (write_data & write_mask);
    end
  end

  always_ff @(posedge read_clk) begin
    if (read_en) begin
      read_data <= mem[read_addr];
    end
  end

endmodule
