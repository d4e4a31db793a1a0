module anp_qr_scale_miter
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  int unsigned LAYERS_MAX  = LAYERS_MAX_DEF,
    localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX),
    localparam int unsigned BEAT_W      = $clog2(beats_per_group(LAYERS_MAX)),
    localparam int unsigned CTX_W       = step_ctx_width(1'b0, LAYERS_MAX) + PU_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ingest_qr_valid,
    input cplx16_t                   ingest_qr_data,
    input logic    [BEAT_PORT_W-1:0] ingest_qr_beat,
    input logic    [    NOISE_W-1:0] ingest_qr_noise,
    input mtag_t                     ingest_qr_tag,
    input desc_t   [  NUM_BANKS-1:0] store_qr_desc
);

  // reset in the first cycle, free after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started || !rst_n);
  end

  // the ingest sends the beats of a group in order, 32 or 64 of them
  logic [BEAT_W-1:0] beat_q;
  logic              gold_ready;
  logic              mutant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (ingest_qr_valid && gold_ready) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_comb begin
    assume (!ingest_qr_valid || ingest_qr_beat == BEAT_PORT_W'(beat_q));
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic                    gold_valid;
  logic   [     ROW_W-1:0] gold_row;
  cplxa_t [LAYERS_MAX-1:0] gold_data;
  logic   [     CTX_W-1:0] gold_ctx;
  logic                    mutant_valid;
  logic   [     ROW_W-1:0] mutant_row;
  cplxa_t [LAYERS_MAX-1:0] mutant_data;
  logic   [     CTX_W-1:0] mutant_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_qr_scale #(
      .QAM1024   (1'b1),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .ingest_qr_valid (ingest_qr_valid),
      .qr_ingest_ready (gold_ready),
      .ingest_qr_data  (ingest_qr_data),
      .ingest_qr_beat  (ingest_qr_beat),
      .ingest_qr_noise (ingest_qr_noise),
      .ingest_qr_tag   (ingest_qr_tag),
      .store_qr_desc   (store_qr_desc),
      .scale_step_valid(gold_valid),
      .scale_step_row  (gold_row),
      .scale_step_data (gold_data),
      .scale_step_ctx  (gold_ctx)
  );

  anp_qr_scale_mutant #(
      .QAM1024   (1'b1),
      .LAYERS_MAX(LAYERS_MAX)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .ingest_qr_valid (ingest_qr_valid),
      .qr_ingest_ready (mutant_ready),
      .ingest_qr_data  (ingest_qr_data),
      .ingest_qr_beat  (ingest_qr_beat),
      .ingest_qr_noise (ingest_qr_noise),
      .ingest_qr_tag   (ingest_qr_tag),
      .store_qr_desc   (store_qr_desc),
      .scale_step_valid(mutant_valid),
      .scale_step_row  (mutant_row),
      .scale_step_data (mutant_data),
      .scale_step_ctx  (mutant_ctx)
  );

  // clock edges since reset, up to the last of the mutant's extra writes
  logic [1:0] edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_q <= '0;
    end else if (edges_q != 2'd3) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  // writes of the original's noise rows and powers after those of the mutant
  logic row_written_q;
  logic power_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_written_q   <= 1'b0;
      power_written_q <= 1'b0;
    end else if (edges_q == 2'd3) begin
      if (u_gold.noise_prod_valid_q) begin
        row_written_q <= 1'b1;
      end
      if (u_gold.noise_row_valid_q) begin
        power_written_q <= 1'b1;
      end
    end
  end

  // the mutant's flag set out of reset writes the noise products, rows and powers once in the
  // first three edges and no other state. Every layer is written again from the same operands
  // in both, so they agree at a read that follows such a write
  a_sigma_equal :
  assert property (@(posedge clk) !rst_n || edges_q != 2'd3
      || u_gold.sigma_valid == u_mutant.sigma_valid);

  a_prod_equal :
  assert property (@(posedge clk) !rst_n || edges_q != 2'd3
      || u_gold.noise_prod_valid_q == u_mutant.noise_prod_valid_q);

  a_row_equal :
  assert property (@(posedge clk) !rst_n || edges_q != 2'd3
      || u_gold.noise_row_valid_q == u_mutant.noise_row_valid_q);

  a_power_read :
  assert property (@(posedge clk) !rst_n || !u_gold.power_last_q || power_written_q);

  // the 8-layer build's rows out read a copy of the noise rows, taken with the last beat of a
  // group, and by a_power_read that copy follows a write of the rows
  logic hold_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_written_q <= 1'b0;
    end else if (edges_q == 2'd3 && u_gold.power_last_q) begin
      hold_written_q <= 1'b1;
    end
  end

  a_row_read :
  assert property (@(posedge clk) !rst_n
      || !(u_gold.fetch_valid_q && u_gold.fetch_row_q >= ROW_W'(NUM_ANT))
      || ((LAYERS_MAX > NUM_LAYERS) ? hold_written_q : row_written_q));

endmodule
