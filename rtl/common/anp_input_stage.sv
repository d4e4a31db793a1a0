module anp_input_stage #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 2,
    // at most one beat taken every 2 cycles
    parameter  bit SPACED  = 1'b0,
    // low in_data bits that upstream holds while it waits, read by the bound checker only
    /* verilator lint_off UNUSEDPARAM */
    parameter  int HELD_W  = WIDTH,
    /* verilator lint_on UNUSEDPARAM */
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic             out_behind
);

  logic ready_q;
  logic in_fire;
  logic out_fire;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_next;

  assign in_ready = ready_q;
  assign in_fire  = in_valid && ready_q;
  assign out_fire = out_valid && out_ready;

  if (DEPTH == 1) begin : g_register
    logic valid_q;
    logic [WIDTH-1:0] data_q;

    // a beat is taken only into an empty register, so a take and a hand-over never meet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (in_fire || out_fire) begin
        valid_q <= in_fire;
      end
    end

    always_ff @(posedge clk) begin
      if (in_fire) begin
        data_q <= in_data;
      end
    end

    assign out_valid  = valid_q;
    assign out_data   = data_q;
    assign count      = COUNT_W'(valid_q);
    assign out_behind = 1'b0;
  end else begin : g_queue
    // the ready rule keeps a beat from ever meeting a full queue
    /* verilator lint_off UNUSEDSIGNAL */
    logic push_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    anp_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(in_fire),
        .push_ready(push_ready),
        .push_data (in_data),
        .pop_valid (out_valid),
        .pop_ready (out_ready),
        .pop_data  (out_data),
        .count     (count)
    );

    assign out_behind = (count > COUNT_W'(1));
  end

  // ready for the next cycle from the occupancy after this one
  always_comb begin
    count_next = count;
    if (in_fire && !out_fire) begin
      count_next = count + COUNT_W'(1);
    end else if (out_fire && !in_fire) begin
      count_next = count - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= enable && (count_next < COUNT_W'(DEPTH)) && !(SPACED && in_fire);
    end
  end

endmodule
