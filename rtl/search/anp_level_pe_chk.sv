module anp_level_pe_chk
  import anp_pkg::*;
#(
    parameter int LEVEL       = 0,
    parameter int CHILDREN    = CAP_LOW,
    parameter int LATENCY     = 6,
    parameter bit QAM256      = QAM256_DEF,
    parameter bit QAM1024     = QAM1024_DEF,
    parameter int LAYERS_MAX  = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         lane_pe_valid,
    input logic                         lane_pe_first,
    input lvl_ctx_t                     lane_pe_ctx,
    input lvl_parent_t [           1:0] lane_pe_parent,
    input logic                         pe_sort_valid,
    input logic                         pe_sort_first,
    input logic                         pe_sort_last,
    input logic        [       K_W-1:0] pe_sort_k,
    input surv_t       [2*CHILDREN-1:0] pe_sort_block
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  // largest penalty of one label bit, a code of 127 at the largest prior weight
  localparam int PEN_LIMIT = (127 * 4095 + 16) >> 5;
  localparam int AXIS = LEVEL % 2;

  // per vector: the blocks come sorted unless the axis has priors, and level 2 may cut
  logic vector_sorted;
  logic vector_cut;
  logic beat_sorted_in;
  logic beat_cut_in;

  always_ff @(posedge clk) begin
    if (lane_pe_valid && lane_pe_first) begin
      vector_sorted <= beat_sorted_in;
      vector_cut    <= beat_cut_in;
    end
  end

  assign beat_sorted_in = lane_pe_first
      ? (!lane_pe_ctx.prior_en || lane_pe_ctx.prior[AXIS] == '0) : vector_sorted;
  assign beat_cut_in = lane_pe_first
      ? (LEVEL == 2 && lane_pe_ctx.prior_en && lane_pe_ctx.narrow && lane_pe_ctx.used) : vector_cut;

  // parents delayed to line up with their children
  logic             beat_valid    [LATENCY+1];
  logic             beat_sorted   [LATENCY+1];
  logic             beat_cut      [LATENCY+1];
  logic             parent_invalid[LATENCY+1] [2];
  logic [PED_W-1:0] parent_ped    [LATENCY+1] [2];

  assign beat_valid[0]  = lane_pe_valid;
  assign beat_sorted[0] = beat_sorted_in;
  assign beat_cut[0]    = beat_cut_in;

  for (genvar side = 0; side < 2; side++) begin : g_input
    assign parent_invalid[0][side] = lane_pe_parent[side].invalid;
    assign parent_ped[0][side]     = lane_pe_parent[side].ped;
  end

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_valid[stage] <= 1'b0;
      end else begin
        beat_valid[stage] <= beat_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      beat_sorted[stage] <= beat_sorted[stage-1];
      beat_cut[stage]    <= beat_cut[stage-1];
      for (int side = 0; side < 2; side++) begin
        parent_invalid[stage][side] <= parent_invalid[stage-1][side];
        parent_ped[stage][side]     <= parent_ped[stage-1][side];
      end
    end
  end

  // the grid of a build without 256-QAM has no room for its points
  if (!QAM256) begin : g_no_qam256
    a_no_qam256 :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first && lane_pe_ctx.used
        |-> lane_pe_ctx.modulation != MOD_QAM256)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // a build without 1024-QAM reads two bits of the code and no PED unit
  if (!QAM1024) begin : g_no_qam1024
    a_no_qam1024 :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first && lane_pe_ctx.used
        |-> lane_pe_ctx.modulation <= MOD_QAM256)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

    a_no_ped_unit :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first && !(PRIOR_INPUT && lane_pe_ctx.prior_en)
        |-> lane_pe_ctx.ped_unit == '0)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // the default build has no coarse PED unit
  if (LAYERS_MAX <= NUM_LAYERS) begin : g_no_coarse
    a_no_coarse :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first |-> !lane_pe_ctx.coarse)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // a build without priors gets its prior fields tied off
  if (!PRIOR_INPUT) begin : g_no_prior
    a_prior_tied_off :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first
        |-> !lane_pe_ctx.prior_en && lane_pe_ctx.ped_down == '0 && lane_pe_ctx.prior == '0)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
  end else begin : g_prior
    // a job without priors has none and the PED unit of its build
    a_job_without_priors :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first && !lane_pe_ctx.prior_en
        |-> lane_pe_ctx.ped_down == '0 && lane_pe_ctx.prior == '0)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

    // the signed PED unit is either a left or a right shift, the right one at most 16
    a_ped_down_range :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first |-> lane_pe_ctx.ped_down <= PD_W'(PED_DOWN_MAX)
        && (lane_pe_ctx.ped_down == '0 || lane_pe_ctx.ped_unit == '0))
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

    // label bits beyond the layer's constellation carry no prior, and no penalty passes the limit
    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      for (genvar n = 0; n < AXIS_BITS_MAX; n++) begin : g_bit
        a_prior_bit :
        assert property (@(posedge clk) disable iff (!chk_rst_n)
            lane_pe_valid && lane_pe_first
            |-> lane_pe_ctx.prior[axis].bits[n].pen <= PEN_W'(PEN_LIMIT)
            && (lane_pe_ctx.used && axis_points(
            lane_pe_ctx.modulation
        ) > 6'(1 << n) || lane_pe_ctx.prior[axis].bits[n] == '0))
        else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end

    // the narrow rule keeps at most 2 children of a parent
    if (LEVEL == 2) begin : g_cut
      for (genvar side = 0; side < 2; side++) begin : g_side
        logic [CHILDREN-1:0] kept;

        for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_rank
          assign kept[rank] = !pe_sort_block[side*CHILDREN+rank].key.invalid;
        end

        a_narrow_kept :
        assert property (@(posedge clk) disable iff (!chk_rst_n)
            pe_sort_valid && beat_cut[LATENCY] |-> $countones(
            kept
        ) <= CAP_NARROW)
        else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !$isunknown(pe_sort_valid))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_latency :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pe_sort_valid == beat_valid[LATENCY])
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_control_known :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pe_sort_valid |-> !$isunknown(
      {pe_sort_first, pe_sort_last, pe_sort_k}
  ))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar rank = 0; rank < CHILDREN; rank++) begin : g_rank
      localparam int COLUMN = side * CHILDREN + rank;

      a_child_known :
      assert property (@(posedge clk) disable iff (!chk_rst_n) pe_sort_valid |-> !$isunknown(
          pe_sort_block[COLUMN]
      ))
      else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

      a_child_ped_grows :
      assert property (@(posedge clk) disable iff (!chk_rst_n)
          pe_sort_valid && !pe_sort_block[COLUMN].key.invalid |->
          !parent_invalid[LATENCY][side]
          && pe_sort_block[COLUMN].key.ped >= parent_ped[LATENCY][side])
      else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

      // penalties reorder a parent's children, and the narrow rule cuts inside the block
      if (rank > 0) begin : g_order
        a_half_sorted :
        assert property (@(posedge clk) disable iff (!chk_rst_n)
            pe_sort_valid && beat_sorted[LATENCY]
            |-> pe_sort_block[COLUMN-1].key <= pe_sort_block[COLUMN].key)
        else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

        a_valid_first :
        assert property (@(posedge clk) disable iff (!chk_rst_n)
            pe_sort_valid && !beat_cut[LATENCY] && !pe_sort_block[COLUMN].key.invalid
            |-> !pe_sort_block[COLUMN-1].key.invalid)
        else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end
  end

endmodule
