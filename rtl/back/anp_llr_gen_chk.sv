module anp_llr_gen_chk
  import anp_pkg::*;
#(
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              lane_llr_valid,
    input logic                              lane_llr_first,
    input logic                              lane_llr_last,
    input final_t  [         1:0]            lane_llr_entry,
    input logic                              llr_disp_valid,
    // only the layer, clip and pad fields and the result flags are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lctx_t                             lane_llr_ctx,
    input result_t                           llr_disp_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [OUT_BITS-1:0][LLR_W-1:0] llr_disp_llr,
    input logic                              llr_disp_code_pop
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  // cycles from the last pair to the result
  localparam int unsigned LATENCY = SOFT_OUTPUT ? (PRIOR_INPUT ? 6 : 5) : 2;
  localparam int unsigned CLIP_LIMIT = (1 << (LLR_W - 1)) - 1;
  localparam logic [NUM_BITS_MAX-1:0] SLOT_MASK = slot_mask(QAM256, QAM1024, LAYERS_MAX);
  localparam int unsigned CLIP_BITS = clip_count_width(LAYERS_MAX);
  localparam int unsigned SYM_BITS = sym_width(QAM256, QAM1024);
  localparam mod_e MOD_LARGEST = QAM1024 ? MOD_QAM1024 : (QAM256 ? MOD_QAM256 : MOD_QAM64);

  logic         list_open_q;
  skey_t        previous_key_q;
  skey_t [ 1:0] entry_key;
  logic         pair_sorted;
  logic         list_sorted;
  logic  [31:0] lists_in;
  logic  [31:0] results_out;

  assign entry_key[0] = '{
          invalid: lane_llr_entry[0].invalid,
          ped: lane_llr_entry[0].ped,
          default: '0
      };
  assign entry_key[1] = '{
          invalid: lane_llr_entry[1].invalid,
          ped: lane_llr_entry[1].ped,
          default: '0
      };

  // valid entries first, then in ped order; slot and rank break ties upstream
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_order(input skey_t earlier, input skey_t later);
    if (earlier.invalid) begin
      key_order = later.invalid;
    end else begin
      key_order = later.invalid || (later.ped >= earlier.ped);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign pair_sorted = key_order(entry_key[0], entry_key[1]);
  assign list_sorted = lane_llr_first || key_order(previous_key_q, entry_key[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_open_q    <= 1'b0;
      previous_key_q <= '0;
      lists_in       <= '0;
      results_out    <= '0;
    end else begin
      if (lane_llr_valid) begin
        list_open_q    <= !lane_llr_last;
        previous_key_q <= entry_key[1];
      end
      if (lane_llr_valid && lane_llr_last) begin
        lists_in <= lists_in + 1;
      end
      if (llr_disp_valid) begin
        results_out <= results_out + 1;
      end
    end
  end

  // list framing
  a_first_opens :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && list_open_q |-> !lane_llr_first);

  a_open_needs_first :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && !list_open_q |-> lane_llr_first);

  a_ml_valid :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && lane_llr_first && !lane_llr_ctx.pad |-> !entry_key[0].invalid);

  a_list_sorted :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid |-> pair_sorted && list_sorted);

  // the generator reads only the build's modulation codes and symbol bits
  logic [1:0][NUM_LAYERS_MAX-1:0] symbol_extended;

  function automatic logic extended(input logic [SYM_W_MAX-1:0] value);
    return (&value[SYM_W_MAX-1:SYM_BITS-1]) || !(|value[SYM_W_MAX-1:SYM_BITS-1]);
  endfunction

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      for (int index = 0; index < NUM_LAYERS_MAX; index++) begin
        symbol_extended[entry][index] = extended(lane_llr_entry[entry].x[index].re) &&
            extended(lane_llr_entry[entry].x[index].im);
      end
    end
  end

  // a job has 1 to LAYERS_MAX layers, each placed in a layer of the build
  a_layers_fit :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && lane_llr_first && !lane_llr_ctx.pad
      |-> lane_llr_ctx.layers != '0 && lane_llr_ctx.layers <= LAYERS_W'(LAYERS_MAX));

  for (genvar index = 0; index < LAYERS_MAX; index++) begin : g_layer
    a_modulation_fits :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_llr_valid && lane_llr_first && !lane_llr_ctx.pad
        && LAYERS_W'(index) < lane_llr_ctx.layers
        |-> lane_llr_ctx.modulation[index] <= MOD_LARGEST);

    if (perm_width(LAYERS_MAX) < PERM_W) begin : g_perm
      a_perm_fits :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          lane_llr_valid && lane_llr_first && !lane_llr_ctx.pad
          && LAYERS_W'(index) < lane_llr_ctx.layers
          |-> lane_llr_ctx.perm[index][PERM_W-1:perm_width(
          LAYERS_MAX
      )] == '0);
    end

    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      a_symbol_extended :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          lane_llr_valid && !lane_llr_entry[entry].invalid |-> symbol_extended[entry][index]);
    end
  end

  if (SOFT_OUTPUT && LLR_W < LLR_W_DEF) begin : g_clip
    a_clip_fits :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_llr_valid && lane_llr_first |-> lane_llr_ctx.llr_clip <= LLR_CLIP_W'(CLIP_LIMIT));
  end

  // one result per list at a fixed latency
  a_result_follows :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && lane_llr_last |-> ##LATENCY llr_disp_valid);

  a_result_count :
  assert property (@(posedge clk) disable iff (!chk_rst_n) llr_disp_valid |-> results_out < lists_in);

  // result content
  a_pad_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      llr_disp_valid && llr_disp_res.pad |->
      llr_disp_llr == '0 && llr_disp_res.hard == '0 && llr_disp_res.clip_count == '0
      && !llr_disp_res.ped_sat);

  a_hard_only :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      llr_disp_valid && !SOFT_OUTPUT |-> llr_disp_llr == '0 && llr_disp_res.clip_count == '0);

  for (genvar slot = 0; slot < OUT_BITS; slot++) begin : g_reserved
    if (!SLOT_MASK[slot]) begin : g_slot
      a_reserved_zero :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          llr_disp_valid |-> !llr_disp_res.hard[slot] && llr_disp_llr[slot] == '0);
    end
  end

  if (OUT_BITS < NUM_BITS_MAX) begin : g_narrow
    a_hard_above_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        llr_disp_valid |-> llr_disp_res.hard[NUM_BITS_MAX-1:OUT_BITS] == '0);
  end

  a_clip_count_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      llr_disp_valid |-> llr_disp_res.clip_count <= CLIP_COUNT_W'(OUT_BITS));

  if (CLIP_BITS < CLIP_COUNT_W) begin : g_clip_narrow
    a_clip_count_top_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        llr_disp_valid |-> llr_disp_res.clip_count[CLIP_COUNT_W-1:CLIP_BITS] == '0);
  end

  c_all_clipped :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      llr_disp_valid && llr_disp_res.clip_count == CLIP_COUNT_W'(OUT_BITS));

  a_reset_idle :
  assert property (@(posedge clk) !chk_rst_n |-> !llr_disp_valid);

  // one prior fifo read per list, two cycles ahead of its result
  if (PRIOR_INPUT) begin : g_prior
    a_code_pop_result :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        llr_disp_code_pop |-> ##2 llr_disp_valid);

    a_result_after_pop :
    assert property (@(posedge clk) disable iff (!chk_rst_n) llr_disp_valid |-> $past(
        llr_disp_code_pop, 2
    ));
  end else begin : g_no_prior
    a_no_code_pop :
    assert property (@(posedge clk) disable iff (!chk_rst_n) !llr_disp_code_pop);
  end

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && lane_llr_last ##1 lane_llr_valid && lane_llr_first);

endmodule
