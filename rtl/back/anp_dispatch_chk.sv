module anp_dispatch_chk
  import anp_pkg::*;
#(
    parameter  int unsigned NUM_LANES         = NUM_LANES_DEF,
    parameter  bit          QAM1024           = QAM1024_DEF,
    parameter  int unsigned LLR_W             = LLR_W_DEF,
    parameter  int unsigned LAYERS_MAX        = LAYERS_MAX_DEF,
    parameter  bit          QAM256            = QAM256_DEF,
    parameter  bit          PRIOR_INPUT       = PRIOR_INPUT_DEF,
    parameter  int unsigned RESULT_FIFO_DEPTH = result_depth(LAYERS_MAX),
    localparam int unsigned CREDIT_W          = $clog2(RESULT_FIFO_DEPTH + 1),
    localparam int unsigned OUT_BITS          = out_bits(QAM1024, LAYERS_MAX)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  rot_disp_valid,
    input logic                                  disp_rot_ready,
    input vec_t                                  rot_disp_vec,
    input dprior_t                               rot_disp_prior,
    input pcode_t                                rot_disp_code,
    input logic    [NUM_LANES-1:0]               disp_lane_valid,
    input vec_t                                  disp_lane_vec,
    input dprior_t                               disp_lane_prior,
    input logic    [NUM_LANES-1:0]               lane_disp_ready,
    input logic    [NUM_LANES-1:0]               lane_disp_empty,
    input logic    [NUM_LANES-1:0]               llr_disp_valid,
    input logic    [NUM_LANES-1:0]               llr_disp_code_pop,
    input pcode_t  [NUM_LANES-1:0]               disp_llr_code,
    input logic                                  disp_pack_valid,
    input logic                                  pack_disp_ready,
    input result_t                               disp_pack_res,
    input logic    [ OUT_BITS-1:0][   LLR_W-1:0] disp_pack_llr,
    input logic    [NUM_LANES-1:0][CREDIT_W-1:0] credit_q,
    input logic    [NUM_LANES-1:0][CREDIT_W-1:0] stored_q,
    input logic    [NUM_LANES-1:0]               lane_release
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  // sequence numbers follow each vector from dispatch to the packer
  int unsigned dispatch_seq;
  int unsigned expected_seq;
  int unsigned lane_pending[NUM_LANES][$];
  int unsigned lane_stored[NUM_LANES][$];
  int unsigned out_queue[$];
  int unsigned out_head_seq;
  logic out_head_known;
  logic [NUM_LANES-1:0] result_unexpected_q;
  logic [NUM_LANES-1:0] release_unexpected_q;
  logic [NUM_LANES-1:0][K_W-1:0] last_k_q;
  int unsigned lane_in_flight[NUM_LANES];
  logic [NUM_LANES-1:0] credit_balanced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_seq <= 0;
      expected_seq <= 0;
      out_queue.delete();
      result_unexpected_q <= '0;
      release_unexpected_q <= '0;
      last_k_q <= '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_pending[lane].delete();
        lane_stored[lane].delete();
      end
    end else begin
      result_unexpected_q  <= '0;
      release_unexpected_q <= '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (disp_lane_valid[lane]) begin
          lane_pending[lane].push_back(dispatch_seq);
          last_k_q[lane] <= rot_disp_vec.ctx.k;
        end
        if (llr_disp_valid[lane]) begin
          if (lane_pending[lane].size() == 0) begin
            result_unexpected_q[lane] <= 1'b1;
          end else begin
            lane_stored[lane].push_back(lane_pending[lane].pop_front());
          end
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_release[lane]) begin
          if (lane_stored[lane].size() == 0) begin
            release_unexpected_q[lane] <= 1'b1;
          end else begin
            out_queue.push_back(lane_stored[lane].pop_front());
          end
        end
      end
      if (|disp_lane_valid) begin
        dispatch_seq <= dispatch_seq + 1;
      end
      if (disp_pack_valid && pack_disp_ready) begin
        void'(out_queue.pop_front());
        expected_seq <= expected_seq + 1;
      end
    end
  end

  always_comb begin
    out_head_known = out_queue.size() != 0;
    out_head_seq   = out_head_known ? out_queue[0] : 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_in_flight[lane] = lane_pending[lane].size();
      credit_balanced[lane] = (int'(credit_q[lane]) + lane_in_flight[lane] + int'(stored_q[lane]))
          == RESULT_FIFO_DEPTH;
    end
  end

  // handshakes
  a_rot_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      rot_disp_valid && !disp_rot_ready |=> rot_disp_valid && $stable(
      rot_disp_vec
  ));

  a_pack_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      disp_pack_valid && !pack_disp_ready |=> disp_pack_valid && $stable(
      disp_pack_res
  ) && $stable(
      disp_pack_llr
  ));

  a_one_lane :
  assert property (@(posedge clk) disable iff (!chk_rst_n) $onehot0(disp_lane_valid));

  a_dispatch_accepted :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      |disp_lane_valid |-> rot_disp_valid && disp_rot_ready && disp_lane_vec == rot_disp_vec);

  a_no_dispatch_idle :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      rot_disp_valid && disp_rot_ready |-> |disp_lane_valid);

  // lane rules
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_lane_ready :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_lane_valid[lane] |-> lane_disp_ready[lane]);

    a_k_rule :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_lane_valid[lane] |-> rot_disp_vec.ctx.k >= last_k_q[lane] || lane_disp_empty[lane]);

    a_credit_range :
    assert property (@(posedge clk) disable iff (!chk_rst_n) credit_q[lane] <= CREDIT_W'(RESULT_FIFO_DEPTH));

    a_credit_needed :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_lane_valid[lane] |-> credit_q[lane] != '0);

    a_credit_balance :
    assert property (@(posedge clk) disable iff (!chk_rst_n) credit_balanced[lane]);

    a_fifo_range :
    assert property (@(posedge clk) disable iff (!chk_rst_n) stored_q[lane] <= CREDIT_W'(RESULT_FIFO_DEPTH));

    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        llr_disp_valid[lane] && !lane_release[lane] |-> stored_q[lane] != CREDIT_W'(RESULT_FIFO_DEPTH));

    a_fifo_no_underflow :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_release[lane] |-> stored_q[lane] != '0);

    a_result_expected :
    assert property (@(posedge clk) disable iff (!chk_rst_n) !result_unexpected_q[lane]);

    a_release_expected :
    assert property (@(posedge clk) disable iff (!chk_rst_n) !release_unexpected_q[lane]);
  end

  if (NUM_LANES > 1) begin : g_choice
    a_lane_zero_first :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_lane_valid[1] |-> !(lane_disp_ready[0] && credit_q[0] != '0
        && (rot_disp_vec.ctx.k >= last_k_q[0] || lane_disp_empty[0])));
  end

  // results leave in dispatch order
  a_order :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      disp_pack_valid && pack_disp_ready |-> out_head_known && out_head_seq == expected_seq);

  if (OUT_BITS < NUM_BITS_MAX) begin : g_narrow
    a_hard_above_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_pack_valid |-> disp_pack_res.hard[NUM_BITS_MAX-1:OUT_BITS] == '0);
  end

  a_reset_idle :
  assert property (@(posedge clk) !chk_rst_n |-> !disp_pack_valid && disp_lane_valid == '0);

  c_credits_out :
  cover property (@(posedge clk) disable iff (!chk_rst_n) credit_q[0] == '0);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      stored_q[0] == CREDIT_W'(RESULT_FIFO_DEPTH) && disp_pack_valid && !pack_disp_ready);

  c_held :
  cover property (@(posedge clk) disable iff (!chk_rst_n) disp_pack_valid && !pack_disp_ready);

  // prior fifo, one word per dispatched vector, read in dispatch order
  localparam logic [NUM_BITS_MAX-1:0] SLOT_MASK = slot_mask(QAM256, QAM1024, LAYERS_MAX);

  function automatic pcode_t kept_code(input pcode_t code);
    kept_code = '0;
    for (int slot = 0; slot < NUM_BITS_MAX; slot++) begin
      if (SLOT_MASK[slot]) begin
        kept_code.code[slot] = LLR_W_MAX'($signed(code.code[slot][LLR_W-1:0]));
      end
    end
  endfunction

  if (PRIOR_INPUT) begin : g_prior
    pcode_t                      code_queue       [NUM_LANES] [$];
    int unsigned                 code_count       [NUM_LANES];
    logic        [NUM_LANES-1:0] code_check_q;
    logic        [NUM_LANES-1:0] code_underflow_q;
    pcode_t      [NUM_LANES-1:0] code_expected_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_check_q     <= '0;
        code_underflow_q <= '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          code_queue[lane].delete();
        end
      end else begin
        code_check_q     <= '0;
        code_underflow_q <= '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (llr_disp_code_pop[lane]) begin
            if (code_queue[lane].size() == 0) begin
              code_underflow_q[lane] <= 1'b1;
            end else begin
              code_check_q[lane]    <= 1'b1;
              code_expected_q[lane] <= code_queue[lane].pop_front();
            end
          end
          if (disp_lane_valid[lane]) begin
            code_queue[lane].push_back(kept_code(rot_disp_code));
          end
        end
      end
    end

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        code_count[lane] = code_queue[lane].size();
      end
    end

    a_prior_pass :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        |disp_lane_valid |-> disp_lane_prior == rot_disp_prior);

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      a_code_no_overflow :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          disp_lane_valid[lane] |-> code_count[lane] < RESULT_FIFO_DEPTH || llr_disp_code_pop[lane]);

      a_code_no_underflow :
      assert property (@(posedge clk) disable iff (!chk_rst_n) !code_underflow_q[lane]);

      a_code_order :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          code_check_q[lane] |-> disp_llr_code[lane] == code_expected_q[lane]);

      c_code_full :
      cover property (@(posedge clk) disable iff (!chk_rst_n) code_count[lane] == RESULT_FIFO_DEPTH);

      c_code_push_pop :
      cover property (@(posedge clk) disable iff (!chk_rst_n)
          disp_lane_valid[lane] && llr_disp_code_pop[lane]);
    end
  end else begin : g_no_prior
    // the inputs of the prior fifo are ignored without the option
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_prior;
    assign unused_prior = ^{rot_disp_prior, rot_disp_code, llr_disp_code_pop};
    /* verilator lint_on UNUSEDSIGNAL */

    a_prior_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        disp_lane_prior == '0 && disp_llr_code == '0);
  end

endmodule
