module anp_dispatch
  import anp_pkg::*;
#(
    parameter int unsigned NUM_LANES = NUM_LANES_DEF,
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter int unsigned RESULT_FIFO_DEPTH = result_depth(LAYERS_MAX),
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             rot_disp_valid,
    output logic                                             disp_rot_ready,
    input  vec_t                                             rot_disp_vec,
    input  dprior_t                                          rot_disp_prior,
    input  pcode_t                                           rot_disp_code,
    output logic    [NUM_LANES-1:0]                          disp_lane_valid,
    output vec_t                                             disp_lane_vec,
    output dprior_t                                          disp_lane_prior,
    input  logic    [NUM_LANES-1:0]                          lane_disp_ready,
    input  logic    [NUM_LANES-1:0]                          lane_disp_empty,
    input  logic    [NUM_LANES-1:0]                          llr_disp_valid,
    input  result_t [NUM_LANES-1:0]                          llr_disp_res,
    input  logic    [NUM_LANES-1:0][OUT_BITS-1:0][LLR_W-1:0] llr_disp_llr,
    input  logic    [NUM_LANES-1:0]                          llr_disp_code_pop,
    output pcode_t  [NUM_LANES-1:0]                          disp_llr_code,
    output logic                                             disp_pack_valid,
    input  logic                                             pack_disp_ready,
    output result_t                                          disp_pack_res,
    output logic    [ OUT_BITS-1:0][   LLR_W-1:0]            disp_pack_llr
);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_layers_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  localparam int unsigned CREDIT_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(RESULT_FIFO_DEPTH);
  localparam int unsigned LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned ORDER_DEPTH = NUM_LANES * RESULT_FIFO_DEPTH;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // stored word, slots the build never fills and a hard build's clip count and llrs left out
  localparam int unsigned LAYER_BITS = layer_bits(QAM1024);
  localparam int unsigned LAYER_SLOTS = (QAM256 || QAM1024) ? LAYER_BITS : LAYER_SLOTS_NO256;
  localparam int unsigned KEPT_SLOTS = LAYERS_MAX * LAYER_SLOTS;
  localparam int unsigned CLIP_BITS = clip_count_width(LAYERS_MAX);
  localparam int unsigned HARD_WORD_W = KEPT_SLOTS + JOB_ID_W + 3;
  localparam int unsigned SOFT_WORD_W = CLIP_BITS + KEPT_SLOTS * LLR_W;
  localparam int unsigned STORE_W = SOFT_OUTPUT ? HARD_WORD_W + SOFT_WORD_W : HARD_WORD_W;

  // the clip count is kept in the soft word, and hard bits past the build's slots are zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HARD_WORD_W-1:0] hard_word(input result_t result);
    hard_word = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      for (int position = 0; position < LAYER_SLOTS; position++) begin
        hard_word[LAYER_SLOTS*layer+position] = result.hard[LAYER_BITS*layer+position];
      end
    end
    hard_word[KEPT_SLOTS+:JOB_ID_W] = result.job_id;
    hard_word[KEPT_SLOTS+JOB_ID_W]  = result.ped_sat;
    hard_word[HARD_WORD_W-2]        = result.last;
    hard_word[HARD_WORD_W-1]        = result.pad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [  NUM_LANES-1:0]               lane_open;
  logic [  NUM_LANES-1:0]               lane_select;
  logic [  NUM_LANES-1:0]               lane_dispatch;
  logic [     LANE_W-1:0]               dispatch_lane;
  logic [  NUM_LANES-1:0][     K_W-1:0] last_k_q;
  logic [  NUM_LANES-1:0][CREDIT_W-1:0] credit_q;
  logic [  NUM_LANES-1:0][CREDIT_W-1:0] stored_q;
  logic [  NUM_LANES-1:0][  ADDR_W-1:0] write_ptr_q;
  logic [  NUM_LANES-1:0][  ADDR_W-1:0] read_ptr_q;
  logic [  NUM_LANES-1:0]               lane_release;
  logic [  NUM_LANES-1:0][ STORE_W-1:0] lane_write_data;
  logic [  NUM_LANES-1:0][ STORE_W-1:0] lane_read_data;

  logic                                 head_valid;
  logic [     LANE_W-1:0]               head_lane;
  logic                                 head_stored;
  logic                                 release_any;
  logic                                 read_valid_q;
  logic                                 out_push_ready;
  logic [OUT_COUNT_W-1:0]               out_count;
  logic                                 out_pop;
  logic                                 out_space;

  // lane choice, lane 0 first
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_open
    assign lane_open[lane] = lane_disp_ready[lane] && (credit_q[lane] != '0)
        && ((rot_disp_vec.ctx.k >= last_k_q[lane]) || lane_disp_empty[lane]);
  end

  always_comb begin
    lane_select   = '0;
    dispatch_lane = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (lane_open[lane]) begin
        lane_select = '0;
        lane_select[lane] = 1'b1;
        dispatch_lane = LANE_W'(lane);
      end
    end
  end

  assign disp_rot_ready  = |lane_open;
  assign lane_dispatch   = {NUM_LANES{rot_disp_valid}} & lane_select;
  assign disp_lane_valid = lane_dispatch;
  assign disp_lane_vec   = rot_disp_vec;

  // priors go to the lane beside their vector
  if (PRIOR_INPUT) begin : g_lane_prior
    assign disp_lane_prior = rot_disp_prior;
  end else begin : g_lane_no_prior
    assign disp_lane_prior = '0;
  end

  // release from the lane at the head of the order
  assign out_pop = disp_pack_valid && pack_disp_ready;
  assign out_space = (OUT_COUNT_W'(read_valid_q) + out_count) <= (OUT_COUNT_W'(1) + OUT_COUNT_W'(out_pop));
  assign release_any = head_valid && head_stored && out_space;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_release[lane] = release_any && (head_lane == LANE_W'(lane));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_k_q[lane] <= '0;
      end else if (lane_dispatch[lane]) begin
        last_k_q[lane] <= rot_disp_vec.ctx.k;
      end
    end

    // credits leave with a dispatch and return with a release
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[lane] <= CREDIT_W'(RESULT_FIFO_DEPTH);
      end else if (lane_dispatch[lane] != lane_release[lane]) begin
        credit_q[lane] <= lane_dispatch[lane] ? credit_q[lane] - 1'b1 : credit_q[lane] + 1'b1;
      end
    end

    // result fifo
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q[lane] <= '0;
      end else if (llr_disp_valid[lane]) begin
        write_ptr_q[lane] <= write_ptr_q[lane] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q[lane] <= '0;
      end else if (lane_release[lane]) begin
        read_ptr_q[lane] <= read_ptr_q[lane] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q[lane] <= '0;
      end else if (llr_disp_valid[lane] != lane_release[lane]) begin
        stored_q[lane] <= llr_disp_valid[lane] ? stored_q[lane] + 1'b1 : stored_q[lane] - 1'b1;
      end
    end

    // a released entry was written in an earlier cycle, so it never meets its own write
    anp_ram_1r1w #(
        .WIDTH(STORE_W),
        .DEPTH(RESULT_FIFO_DEPTH)
    ) u_results (
        .clk       (clk),
        .write_en  (llr_disp_valid[lane]),
        .write_addr(write_ptr_q[lane]),
        .write_data(lane_write_data[lane]),
        .read_en   (lane_release[lane]),
        .read_addr (read_ptr_q[lane]),
        .read_data (lane_read_data[lane])
    );

    // prior fifo, written at dispatch and read once per vector by the lane's llr generator
    if (PRIOR_INPUT) begin : g_prior
      localparam int unsigned CODE_W = KEPT_SLOTS * LLR_W;

      logic   [ADDR_W-1:0] code_write_ptr_q;
      logic   [ADDR_W-1:0] code_read_ptr_q;
      logic   [CODE_W-1:0] code_write_data;
      logic   [CODE_W-1:0] code_read_data;
      pcode_t              lane_code;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          code_write_ptr_q <= '0;
        end else if (lane_dispatch[lane]) begin
          code_write_ptr_q <= code_write_ptr_q + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          code_read_ptr_q <= '0;
        end else if (llr_disp_code_pop[lane]) begin
          code_read_ptr_q <= code_read_ptr_q + 1'b1;
        end
      end

      always_comb begin
        for (int layer = 0; layer < LAYERS_MAX; layer++) begin
          for (int position = 0; position < LAYER_SLOTS; position++) begin
            code_write_data[(LAYER_SLOTS*layer+position)*LLR_W+:LLR_W] =
                rot_disp_code.code[LAYER_BITS*layer+position][LLR_W-1:0];
          end
        end
      end

      // credits bound the fifo to the result depth, and a vector reaches its llr generator
      // cycles after its dispatch, so a read never meets its own write
      anp_ram_1r1w #(
          .WIDTH(CODE_W),
          .DEPTH(RESULT_FIFO_DEPTH)
      ) u_codes (
          .clk       (clk),
          .write_en  (lane_dispatch[lane]),
          .write_addr(code_write_ptr_q),
          .write_data(code_write_data),
          .read_en   (llr_disp_code_pop[lane]),
          .read_addr (code_read_ptr_q),
          .read_data (code_read_data)
      );

      always_comb begin
        lane_code = '0;
        for (int layer = 0; layer < LAYERS_MAX; layer++) begin
          for (int position = 0; position < LAYER_SLOTS; position++) begin
            lane_code.code[LAYER_BITS*layer+position] =
                LLR_W_MAX'($signed(code_read_data[(LAYER_SLOTS*layer+position)*LLR_W+:LLR_W]));
          end
        end
      end

      assign disp_llr_code[lane] = lane_code;
    end else begin : g_no_prior
      assign disp_llr_code[lane] = '0;
    end
  end

  // lane order
  if (NUM_LANES > 1) begin : g_order
    logic order_push_ready;
    logic [$clog2(ORDER_DEPTH + 1)-1:0] order_count;

    anp_fifo #(
        .WIDTH(LANE_W),
        .DEPTH(ORDER_DEPTH)
    ) u_order (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(|lane_dispatch),
        .push_ready(order_push_ready),
        .push_data (dispatch_lane),
        .pop_valid (head_valid),
        .pop_ready (release_any),
        .pop_data  (head_lane),
        .count     (order_count)
    );

    // credits bound the queue, so it never fills
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_order;
    assign unused_order = ^{order_push_ready, order_count};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_single
    // dispatch_lane has one value, so the single lane is always the head
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_dispatch_lane;
    assign unused_dispatch_lane = ^dispatch_lane;
    /* verilator lint_on UNUSEDSIGNAL */

    assign head_valid = stored_q[0] != '0;
    assign head_lane = '0;
  end

  always_comb begin
    head_stored = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (head_lane == LANE_W'(lane)) begin
        head_stored = stored_q[lane] != '0;
      end
    end
  end

  // read data lands one cycle after the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= release_any;
    end
  end

  logic [STORE_W-1:0] read_data;

  if (NUM_LANES > 1) begin : g_read_mux
    logic [LANE_W-1:0] read_lane_q;

    always_ff @(posedge clk) begin
      if (release_any) begin
        read_lane_q <= head_lane;
      end
    end

    assign read_data = lane_read_data[read_lane_q];
  end else begin : g_read_single
    assign read_data = lane_read_data[0];
  end

  function automatic result_t hard_result(input logic [HARD_WORD_W-1:0] word);
    hard_result = '0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      for (int position = 0; position < LAYER_SLOTS; position++) begin
        hard_result.hard[LAYER_BITS*layer+position] = word[LAYER_SLOTS*layer+position];
      end
    end
    hard_result.job_id  = word[KEPT_SLOTS+:JOB_ID_W];
    hard_result.ped_sat = word[KEPT_SLOTS+JOB_ID_W];
    hard_result.last    = word[HARD_WORD_W-2];
    hard_result.pad     = word[HARD_WORD_W-1];
  endfunction

  logic [STORE_W-1:0] out_data;

  anp_fifo #(
      .WIDTH(STORE_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_q),
      .push_ready(out_push_ready),
      .push_data (read_data),
      .pop_valid (disp_pack_valid),
      .pop_ready (pack_disp_ready),
      .pop_data  (out_data),
      .count     (out_count)
  );

  // stored word packing
  if (SOFT_OUTPUT) begin : g_soft_word
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      logic [SOFT_WORD_W-1:0] lane_soft_word;

      always_comb begin
        lane_soft_word = '0;
        lane_soft_word[CLIP_BITS-1:0] = llr_disp_res[lane].clip_count[CLIP_BITS-1:0];
        for (int layer = 0; layer < LAYERS_MAX; layer++) begin
          for (int position = 0; position < LAYER_SLOTS; position++) begin
            lane_soft_word[CLIP_BITS+(LAYER_SLOTS*layer+position)*LLR_W+:LLR_W] =
                llr_disp_llr[lane][LAYER_BITS*layer+position];
          end
        end
      end

      assign lane_write_data[lane] = {lane_soft_word, hard_word(llr_disp_res[lane])};
    end

    logic [SOFT_WORD_W-1:0] out_soft_word;

    assign out_soft_word = out_data[HARD_WORD_W+:SOFT_WORD_W];

    always_comb begin
      disp_pack_res            = hard_result(out_data[HARD_WORD_W-1:0]);
      disp_pack_res.clip_count = CLIP_COUNT_W'(out_soft_word[CLIP_BITS-1:0]);
      disp_pack_llr            = '0;
      for (int layer = 0; layer < LAYERS_MAX; layer++) begin
        for (int position = 0; position < LAYER_SLOTS; position++) begin
          disp_pack_llr[LAYER_BITS*layer+position] =
              out_soft_word[CLIP_BITS+(LAYER_SLOTS*layer+position)*LLR_W+:LLR_W];
        end
      end
    end
  end else begin : g_hard_word
    // a hard build has no llrs or clip counts to keep
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_soft;
    assign unused_soft = ^llr_disp_llr;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assign lane_write_data[lane] = hard_word(llr_disp_res[lane]);
    end

    assign disp_pack_res = hard_result(out_data);
    assign disp_pack_llr = '0;
  end

  // codes of slots the build never fills are not kept, and a build without priors reads none
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prior;
  if (PRIOR_INPUT) begin : g_prior_unused
    assign unused_prior = ^rot_disp_code;
  end else begin : g_no_prior_unused
    assign unused_prior = ^{rot_disp_prior, rot_disp_code, llr_disp_code_pop};
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // out_space reserves the slot, so the push is always taken
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_out;
  assign unused_out = out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
