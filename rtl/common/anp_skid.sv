module anp_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic out_load;
  logic out_data_en;
  logic skid_load;

  // in_ready comes straight from a flop
  assign in_ready = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data = out_data_q;

  assign out_load = !out_valid_q || out_ready;
  assign out_data_en = out_load && (skid_valid_q || in_valid);
  assign skid_load = in_valid && in_ready && !out_load;

  // output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= skid_valid_q || in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_data_en) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  // skid stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (skid_load || out_load) begin
      skid_valid_q <= skid_load;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule
