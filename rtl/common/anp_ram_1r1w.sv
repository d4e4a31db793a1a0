module anp_ram_1r1w
  import anp_ram_pkg::*;
#(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  write_en,
    input  logic [ADDR_WIDTH-1:0] write_addr,
    input  logic [     WIDTH-1:0] write_data,
    input  logic                  read_en,
    input  logic [ADDR_WIDTH-1:0] read_addr,
    output logic [     WIDTH-1:0] read_data
);

  // a read of the word being written returns the old word
`ifdef ANP_SYNTH_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // register-file macros
  localparam int MACROS = 3;
  localparam macro_table_t MACRO_SHAPES = '{
      0: '{depth: 32, width: 46, size_x: 608, size_y: 1680},
      1: '{depth: 64, width: 64, size_x: 836, size_y: 2800},
      2: '{depth: 128, width: 64, size_x: 836, size_y: 3360},
      default: '0
  };

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= mem[read_addr];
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

    logic [ROW_WIDTH+MACRO_ADDR_WIDTH-1:0] write_addr_full;
    logic [ROW_WIDTH+MACRO_ADDR_WIDTH-1:0] read_addr_full;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] read_row_q;
    logic [FULL_WIDTH-1:0] write_data_full;
    logic [ROWS-1:0] row_write_en;
    logic [ROWS-1:0] row_read_en;
    // padding bits of the top column and rows past the last are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FULL_WIDTH-1:0] row_read_data[2**ROW_WIDTH];
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_addr_full = (ROW_WIDTH + MACRO_ADDR_WIDTH)'(write_addr);
    assign read_addr_full = (ROW_WIDTH + MACRO_ADDR_WIDTH)'(read_addr);
    assign write_row = (ROWS > 1) ? write_addr_full[MACRO_ADDR_WIDTH+:ROW_WIDTH] : '0;
    assign read_row = (ROWS > 1) ? read_addr_full[MACRO_ADDR_WIDTH+:ROW_WIDTH] : '0;
    assign write_data_full = FULL_WIDTH'(write_data);

    // a single row needs no read select, which would fan out to every data bit
    if (ROWS > 1) begin : g_read_row
      always_ff @(posedge clk) begin
        if (read_en) begin
          read_row_q <= read_row;
        end
      end
    end else begin : g_one_row
      assign read_row_q = '0;
    end

    assign read_data = row_read_data[read_row_q][WIDTH-1:0];

    // rows past the last keep the read mux a full power of two
    for (genvar row = ROWS; row < 2 ** ROW_WIDTH; row++) begin : g_spare_row
      assign row_read_data[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_write_en[row] = write_en && (write_row == ROW_WIDTH'(row));
      assign row_read_en[row]  = read_en && (read_row == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (MACRO)
          0: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_write_en[row]),
                .waddr_in (write_addr_full[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_read_en[row]),
                .raddr_in (read_addr_full[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_write_en[row]),
                .waddr_in (write_addr_full[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_read_en[row]),
                .raddr_in (read_addr_full[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_write_en[row]),
                .waddr_in (write_addr_full[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_read_en[row]),
                .raddr_in (read_addr_full[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end
  end

endmodule
