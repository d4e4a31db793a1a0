module anp_level_pe_chk
  import anp_pkg::*;
#(
    parameter int CHILDREN   = CAP_LOW,
    parameter int LATENCY    = 6,
    parameter bit QAM256     = QAM256_DEF,
    parameter bit QAM1024    = QAM1024_DEF,
    parameter int LAYERS_MAX = LAYERS_MAX_DEF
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

  // parents delayed to line up with their children
  logic             beat_valid    [LATENCY+1];
  logic             parent_invalid[LATENCY+1] [2];
  logic [PED_W-1:0] parent_ped    [LATENCY+1] [2];

  assign beat_valid[0] = lane_pe_valid;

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
        lane_pe_valid && lane_pe_first |-> lane_pe_ctx.ped_unit == '0)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
  end

  // the default build has no coarse PED unit
  if (LAYERS_MAX <= NUM_LAYERS) begin : g_no_coarse
    a_no_coarse :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        lane_pe_valid && lane_pe_first |-> !lane_pe_ctx.coarse)
    else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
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

      if (rank > 0) begin : g_order
        a_half_sorted :
        assert property (@(posedge clk) disable iff (!chk_rst_n)
            pe_sort_valid |-> pe_sort_block[COLUMN-1].key <= pe_sort_block[COLUMN].key)
        else anp_search_chk_pkg::assertion_failed($sformatf("%m"));
      end
    end
  end

endmodule
