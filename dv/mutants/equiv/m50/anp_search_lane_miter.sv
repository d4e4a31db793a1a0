module anp_search_lane_miter
  import anp_pkg::*;
#(
    parameter int KMAX        = KMAX_DEF,
    parameter bit QAM256      = QAM256_DEF,
    parameter bit QAM1024     = QAM1024_DEF,
    parameter int LAYERS_MAX  = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF
) (
    input logic    clk,
    input logic    rst_n,
    input logic    disp_lane_valid,
    input vec_t    disp_lane_vec,
    input dprior_t disp_lane_prior
);

  logic         gold_ready;
  logic         gold_empty;
  logic         gold_valid;
  logic         gold_first;
  logic         gold_last;
  final_t [1:0] gold_entry;
  lctx_t        gold_ctx;
  logic         mutant_ready;
  logic         mutant_empty;
  logic         mutant_valid;
  logic         mutant_first;
  logic         mutant_last;
  final_t [1:0] mutant_entry;
  lctx_t        mutant_ctx;

  anp_search_lane #(
      .KMAX       (KMAX),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_lane_valid(disp_lane_valid),
      .disp_lane_vec  (disp_lane_vec),
      .disp_lane_prior(disp_lane_prior),
      .lane_disp_ready(gold_ready),
      .lane_disp_empty(gold_empty),
      .lane_llr_valid (gold_valid),
      .lane_llr_first (gold_first),
      .lane_llr_last  (gold_last),
      .lane_llr_entry (gold_entry),
      .lane_llr_ctx   (gold_ctx)
  );

  anp_search_lane_mutant #(
      .KMAX       (KMAX),
      .QAM256     (QAM256),
      .QAM1024    (QAM1024),
      .LAYERS_MAX (LAYERS_MAX),
      .PRIOR_INPUT(PRIOR_INPUT)
  ) u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .disp_lane_valid(disp_lane_valid),
      .disp_lane_vec  (disp_lane_vec),
      .disp_lane_prior(disp_lane_prior),
      .lane_disp_ready(mutant_ready),
      .lane_disp_empty(mutant_empty),
      .lane_llr_valid (mutant_valid),
      .lane_llr_first (mutant_first),
      .lane_llr_last  (mutant_last),
      .lane_llr_entry (mutant_entry),
      .lane_llr_ctx   (mutant_ctx)
  );

  localparam int LEVELS = levels(LAYERS_MAX);

  function automatic lvl_ctx_t without_rows(input lvl_ctx_t ctx);
    without_rows = ctx;
    without_rows.z = '0;
    without_rows.r_off = '0;
  endfunction

  // the context FIFOs, elements and sorters are cut, and as each is the same RTL in both lanes
  // and starts from the same state, its outputs are taken equal and its inputs are checked
  for (genvar level = 1; level <= LEVELS; level++) begin : g_boundary
    int offset;

    assign offset = u_gold.record_offset(level);

    always_comb begin
      assume (u_gold.g_boundary[level].push_ready == u_mutant.g_boundary[level].push_ready);
      assume (u_gold.g_boundary[level].pop_valid == u_mutant.g_boundary[level].pop_valid);
      assume (u_gold.g_boundary[level].pop_data == u_mutant.g_boundary[level].pop_data);
      assume (u_gold.g_boundary[level].count == u_mutant.g_boundary[level].count);
    end

    always_comb begin
      assert (u_gold.level_start[level-1] == u_mutant.level_start[level-1]);
      assert (u_gold.level_start[level] == u_mutant.level_start[level]);
      assert (((u_gold.level_record[level-1] ^ u_mutant.level_record[level-1]) >> offset) == '0);
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    always_comb begin
      assume (u_gold.g_level[level].pe_sort_valid == u_mutant.g_level[level].pe_sort_valid);
      assume (u_gold.g_level[level].pe_sort_first == u_mutant.g_level[level].pe_sort_first);
      assume (u_gold.g_level[level].pe_sort_last == u_mutant.g_level[level].pe_sort_last);
      assume (u_gold.g_level[level].pe_sort_k == u_mutant.g_level[level].pe_sort_k);
      assume (u_gold.g_level[level].pe_sort_block == u_mutant.g_level[level].pe_sort_block);
      assume (u_gold.level_valid[level+1] == u_mutant.level_valid[level+1]);
      assume (u_gold.level_first[level+1] == u_mutant.level_first[level+1]);
      assume (u_gold.level_last[level+1] == u_mutant.level_last[level+1]);
      assume (u_gold.level_k[level+1] == u_mutant.level_k[level+1]);
      assume (u_gold.g_level[level].sort_lane_stored == u_mutant.g_level[level].sort_lane_stored);
    end

    always_comb begin
      assert (u_gold.level_valid[level] == u_mutant.level_valid[level]);
      assert (u_gold.level_first[level] == u_mutant.level_first[level]);
      assert (u_gold.level_last[level] == u_mutant.level_last[level]);
      assert (u_gold.level_k[level] == u_mutant.level_k[level]);
      assert (u_gold.g_level[level].lane_pe_parent == u_mutant.g_level[level].lane_pe_parent);
      assert (u_gold.g_level[level].pe_sort_stored == u_mutant.g_level[level].pe_sort_stored);
    end

    // an imaginary element does not read z or r_off, see anp_level_pe_rows_miter
    if (level % 2 == 1) begin : g_imaginary
      always_comb begin
        assert (without_rows(u_gold.g_level[level].lane_pe_ctx) ==
                without_rows(u_mutant.g_level[level].lane_pe_ctx));
      end
    end else begin : g_real
      always_comb begin
        assert (u_gold.g_level[level].lane_pe_ctx == u_mutant.g_level[level].lane_pe_ctx);
      end
    end
  end

  always_comb begin
    assert (gold_ready == mutant_ready);
    assert (gold_empty == mutant_empty);
    assert (gold_valid == mutant_valid);
    assert (gold_first == mutant_first);
    assert (gold_last == mutant_last);
    assert (gold_entry == mutant_entry);
    assert (gold_ctx == mutant_ctx);
  end

endmodule
