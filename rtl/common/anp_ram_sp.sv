module anp_ram_sp #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // a write also reads, and rdata returns the word as it was before the write
`ifdef ANP_SYNTH_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        rdata <= mem[addr];
      end
    end
  end else begin : g_macros
    // macro shape by depth, tiled over width and depth
    localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 64) ? 256 :
                                 (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 256) ? 32 : 39;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [ROW_WIDTH+MACRO_ADDR_WIDTH-1:0] addr_full;
    logic [MACRO_ADDR_WIDTH-1:0] word_addr;
    logic [ROW_WIDTH-1:0] row_addr;
    logic [ROW_WIDTH-1:0] read_row_q;
    logic [FULL_WIDTH-1:0] wdata_full;
    logic [ROWS-1:0] row_en;
    // padding bits of the top column and rows past the last are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FULL_WIDTH-1:0] row_rdata[2**ROW_WIDTH];
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr_full  = (ROW_WIDTH + MACRO_ADDR_WIDTH)'(addr);
    assign word_addr  = addr_full[MACRO_ADDR_WIDTH-1:0];
    assign row_addr   = (ROWS > 1) ? addr_full[MACRO_ADDR_WIDTH+:ROW_WIDTH] : '0;
    assign wdata_full = FULL_WIDTH'(wdata);

    // a single row needs no read select, which would fan out to every data bit
    if (ROWS > 1) begin : g_read_row
      always_ff @(posedge clk) begin
        if (en) begin
          read_row_q <= row_addr;
        end
      end
    end else begin : g_one_row
      assign read_row_q = '0;
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];

    // rows past the last keep the read mux a full power of two
    for (genvar row = ROWS; row < 2 ** ROW_WIDTH; row++) begin : g_spare_row
      assign row_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_en[row] = en && (row_addr == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en[row]),
              .we_in  (we),
              .addr_in(word_addr),
              .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en[row]),
              .we_in  (we),
              .addr_in(word_addr),
              .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en[row]),
              .we_in  (we),
              .addr_in(word_addr),
              .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en[row]),
              .we_in  (we),
              .addr_in(word_addr),
              .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
