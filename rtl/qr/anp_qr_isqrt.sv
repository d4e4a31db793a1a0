module anp_qr_isqrt #(
    parameter  int unsigned IN_W      = 16,
    parameter  int unsigned PAD_PAIRS = 13,
    localparam int unsigned ROOT_W    = IN_W / 2 + PAD_PAIRS
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [  IN_W-1:0] in_value,
    output logic              out_valid,
    output logic [ROOT_W-1:0] out_root
);

  // one result bit a stage, radicand in_value * 4^PAD_PAIRS
  localparam int unsigned IN_PAIRS = IN_W / 2;
  localparam int unsigned STAGES = ROOT_W;
  localparam int unsigned REM_W = ROOT_W + 2;

  logic [STAGES:0] valid_q;
  logic [REM_W-1:0] rem_q[STAGES];
  logic [ROOT_W-1:0] root_q[STAGES+1];
  logic [IN_W-1:0] value_q[IN_PAIRS];

  assign valid_q[0] = in_valid;
  assign rem_q[0]   = '0;
  assign root_q[0]  = '0;
  assign value_q[0] = in_value;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [1:0] pair;
    logic [REM_W+1:0] partial;
    logic [REM_W+1:0] trial;
    // a remainder never needs the top two bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [REM_W+1:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */
    logic fits;

    if (stage < IN_PAIRS) begin : g_pair
      assign pair = value_q[stage][IN_W-1-:2];
    end else begin : g_zero
      assign pair = 2'b00;
    end

    assign partial = {rem_q[stage], pair};
    assign trial = (REM_W + 2)'({root_q[stage], 2'b01});
    assign diff = partial - trial;
    assign fits = partial >= trial;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= valid_q[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[stage]) begin
        root_q[stage+1] <= {root_q[stage][ROOT_W-2:0], fits};
      end
    end

    if (stage + 1 < STAGES) begin : g_rem
      always_ff @(posedge clk) begin
        if (valid_q[stage]) begin
          rem_q[stage+1] <= fits ? diff[REM_W-1:0] : partial[REM_W-1:0];
        end
      end
    end

    if (stage + 1 < IN_PAIRS) begin : g_value
      always_ff @(posedge clk) begin
        if (valid_q[stage]) begin
          value_q[stage+1] <= value_q[stage] << 2;
        end
      end
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_root  = root_q[STAGES];

endmodule
