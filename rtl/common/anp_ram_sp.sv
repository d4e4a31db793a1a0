module anp_ram_sp
  import anp_ram_pkg::*;
#(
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

  // one-port macros
  localparam int MACROS = 15;
  localparam macro_table_t MACRO_SHAPES = '{
      0: '{depth: 32, width: 46, size_x: 608, size_y: 1120},
      1: '{depth: 64, width: 20, size_x: 532, size_y: 1120},
      2: '{depth: 64, width: 21, size_x: 551, size_y: 1120},
      3: '{depth: 64, width: 22, size_x: 589, size_y: 1120},
      4: '{depth: 64, width: 25, size_x: 1311, size_y: 600},
      5: '{depth: 64, width: 28, size_x: 1463, size_y: 600},
      6: '{depth: 64, width: 256, size_x: 3325, size_y: 4680},
      7: '{depth: 128, width: 64, size_x: 1672, size_y: 2160},
      8: '{depth: 256, width: 32, size_x: 836, size_y: 4200},
      9: '{depth: 256, width: 34, size_x: 893, size_y: 4200},
      10: '{depth: 256, width: 64, size_x: 1672, size_y: 4200},
      11: '{depth: 256, width: 128, size_x: 1672, size_y: 8400},
      12: '{depth: 256, width: 256, size_x: 3325, size_y: 8400},
      13: '{depth: 512, width: 8, size_x: 418, size_y: 4200},
      14: '{depth: 2048, width: 39, size_x: 2033, size_y: 16660},
      default: '0
  };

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
    localparam int MACRO = least_area_macro(MACRO_SHAPES, MACROS, WIDTH, DEPTH);
    localparam macro_shape_t SHAPE = MACRO_SHAPES[MACRO];
    localparam int MACRO_DEPTH = SHAPE.depth;
    localparam int MACRO_WIDTH = SHAPE.width;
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
        case (MACRO)
          0: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          8: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          9: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          10: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          11: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          12: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          13: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          14: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end
  end

endmodule
