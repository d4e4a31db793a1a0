module anp_search_lane_chk
  import anp_pkg::*;
#(
    parameter  int KMAX        = KMAX_DEF,
    parameter  bit QAM1024     = QAM1024_DEF,
    parameter  int LAYERS_MAX  = LAYERS_MAX_DEF,
    parameter  bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int LEVELS      = levels(LAYERS_MAX)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               disp_lane_valid,
    input logic    [ K_W-1:0] disp_lane_k,
    input vec_t               disp_lane_vec,
    input dprior_t            disp_lane_prior,
    input logic               lane_disp_ready,
    input logic               lane_disp_empty,
    input logic               lane_llr_valid,
    input logic               lane_llr_first,
    input logic               lane_llr_last,
    input logic               level_valid       [LEVELS+1],
    input logic               level_first       [LEVELS+1],
    input logic               level_last        [LEVELS+1],
    input surv_t   [     1:0] level_parent      [LEVELS+1],
    input logic    [LEVELS:1] boundary_overflow,
    input logic    [LEVELS:1] boundary_underflow
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int DEPTH = 64;
  localparam int POINTER_W = $clog2(DEPTH);

  typedef logic [KMAX-1:0][PED_W:0] list_t;

  logic                 take;
  logic [      K_W-1:0] take_k;
  logic [      K_W-1:0] take_pairs;
  logic [      K_W-1:0] previous_k;
  logic [      K_W-1:0] required_gap;
  logic [          7:0] since_take;
  logic                 taken_before;
  logic [  POINTER_W:0] outstanding;
  logic [      K_W-1:0] pairs_queue  [DEPTH];
  logic [POINTER_W-1:0] queue_write;
  logic [POINTER_W-1:0] queue_read;
  logic [      K_W-1:0] out_pairs;
  logic [      K_W-1:0] out_index;
  logic                 out_done;

  assign take       = disp_lane_valid && lane_disp_ready;
  assign take_k     = disp_lane_k;
  assign take_pairs = (take_k + K_W'(1)) >> 1;
  assign out_done   = lane_llr_valid && lane_llr_last;
  assign out_pairs  = pairs_queue[queue_read];

  // spacing since the previous acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_k   <= '0;
      required_gap <= '0;
      since_take   <= '0;
      taken_before <= 1'b0;
    end else if (take) begin
      previous_k   <= take_k;
      required_gap <= (take_pairs > K_W'(2)) ? take_pairs : K_W'(2);
      since_take   <= 8'd1;
      taken_before <= 1'b1;
    end else if (since_take != 8'hFF) begin
      since_take <= since_take + 8'd1;
    end
  end

  // vectors inside the lane, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      queue_write <= '0;
      queue_read  <= '0;
      out_index   <= '0;
    end else begin
      outstanding <= outstanding + (POINTER_W + 1)'(take) - (POINTER_W + 1)'(out_done);
      if (take) begin
        queue_write <= queue_write + POINTER_W'(1);
      end
      if (out_done) begin
        queue_read <= queue_read + POINTER_W'(1);
      end
      if (lane_llr_valid) begin
        out_index <= lane_llr_last ? '0 : out_index + K_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pairs_queue[queue_write] <= take_pairs;
    end
  end

  // shared fields within the build's codes, layers and widths
  localparam int Z_WIDTH = z_width(QAM1024, LAYERS_MAX);

  logic take_codes_known;
  logic take_fields_narrow;
  logic take_layers_known;

  // a prior job of the prior build takes its own ped unit in every build
  always_comb begin
    take_codes_known = 1'b1;
    take_fields_narrow = disp_lane_vec.ctx.ped_unit == '0
        || (PRIOR_INPUT && disp_lane_vec.ctx.prior_en);
    take_layers_known  = disp_lane_vec.ctx.layers >= LAYERS_W'(1)
        && disp_lane_vec.ctx.layers <= LAYERS_W'(LAYERS_MAX);
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      cplxz_t z;
      z = disp_lane_vec.z[layer];
      if (layer < LAYERS_MAX) begin
        take_codes_known &= disp_lane_vec.ctx.modulation[layer] <= MOD_QAM1024;
        take_fields_narrow &= disp_lane_vec.ctx.modulation[layer] <= MOD_QAM256;
        take_layers_known &= (z.re[Z_W_MAX-1:Z_WIDTH-1] == '0 || z.re[Z_W_MAX-1:Z_WIDTH-1] == '1)
            && (z.im[Z_W_MAX-1:Z_WIDTH-1] == '0 || z.im[Z_W_MAX-1:Z_WIDTH-1] == '1);
      end else begin
        take_layers_known &= z == '0;
      end
    end
  end

  // priors only for a prior job, and only at the label bits of its own layers
  logic take_prior_allowed;
  logic take_prior_placed;

  always_comb begin
    take_prior_allowed = disp_lane_vec.ctx.ped_down == '0
        || (PRIOR_INPUT && disp_lane_vec.ctx.prior_en);
    take_prior_allowed &= PRIOR_INPUT || !disp_lane_vec.ctx.prior_en;
    take_prior_placed = 1'b1;
    for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
      int label_bits;
      label_bits = $clog2(int'(axis_points(disp_lane_vec.ctx.modulation[layer])));
      for (int axis = 0; axis < 2; axis++) begin
        for (int index = 0; index < AXIS_BITS_MAX; index++) begin
          if (disp_lane_prior.axis[layer][axis].bits[index] != '0
              && (!PRIOR_INPUT || !disp_lane_vec.ctx.prior_en || disp_lane_vec.ctx.pad
                  || LAYERS_W'(layer) >= disp_lane_vec.ctx.layers || index >= label_bits)) begin
            take_prior_placed = 1'b0;
          end
        end
      end
    end
  end

  // path metrics never fall from a parent to its children
  logic [LEVELS-1:0] ped_error;

  for (genvar level = 0; level < LEVELS; level++) begin : g_ped
    list_t       lists    [$];
    list_t       capture;
    list_t       checking;
    logic  [4:0] pair;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lists.delete();
        pair <= '0;
        ped_error[level] <= 1'b0;
      end else begin
        list_t parents;
        int    beat;
        logic  error;

        if (level_valid[level]) begin
          beat = level_first[level] ? 0 : int'(pair) + 1;
          parents = capture;
          for (int side = 0; side < 2; side++) begin
            if (2 * beat + side < KMAX) begin
              parents[2*beat+side] = {
                level_parent[level][side].key.invalid, level_parent[level][side].key.ped
              };
            end
          end
          capture <= parents;
          pair <= 5'(beat);
          if (level_last[level]) begin
            lists.push_back(parents);
          end
        end

        error = 1'b0;
        if (level_valid[level+1]) begin
          parents = checking;
          if (level_first[level+1]) begin
            if (lists.size() == 0) begin
              error = 1'b1;
            end else begin
              parents = lists.pop_front();
            end
          end
          checking <= parents;
          for (int side = 0; side < 2; side++) begin
            logic [SLOT_IDX_W-1:0] slot;
            slot = level_parent[level+1][side].key.parent_slot;
            if (!level_parent[level+1][side].key.invalid) begin
              if (parents[slot][PED_W]
                  || level_parent[level+1][side].key.ped < parents[slot][PED_W-1:0]) begin
                error = 1'b1;
              end
            end
          end
        end
        ped_error[level] <= error;
      end
    end
  end

  // acceptance
  a_take_k_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      take |-> take_k >= K_W'(1) && take_k <= K_W'(KMAX))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_take_spacing :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      take && taken_before |-> since_take >= 8'(required_gap))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_ready_after_spacing :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      taken_before && since_take >= 8'(required_gap) |-> lane_disp_ready)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_modulation_code :
  assert property (@(posedge clk) disable iff (!chk_rst_n) take |-> take_codes_known)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_default_widths :
  assert property (@(posedge clk) disable iff (!chk_rst_n) take && !QAM1024 |-> take_fields_narrow)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_layers_and_z :
  assert property (@(posedge clk) disable iff (!chk_rst_n) take |-> take_layers_known)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_prior_job :
  assert property (@(posedge clk) disable iff (!chk_rst_n) take |-> take_prior_allowed)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_ped_down_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      take |-> disp_lane_vec.ctx.ped_down <= PD_W'(PED_DOWN_MAX))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_prior_placed :
  assert property (@(posedge clk) disable iff (!chk_rst_n) take && PRIOR_INPUT |-> take_prior_placed)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_smaller_k_waits :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      take && take_k < previous_k |-> lane_disp_empty)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_empty :
  assert property (@(posedge clk) disable iff (!chk_rst_n) lane_disp_empty == (outstanding == '0))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_context_room :
  assert property (@(posedge clk) disable iff (!chk_rst_n) boundary_overflow == '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_context_present :
  assert property (@(posedge clk) disable iff (!chk_rst_n) boundary_underflow == '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  // output framing
  a_out_expected :
  assert property (@(posedge clk) disable iff (!chk_rst_n) lane_llr_valid |-> outstanding != '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_out_first :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid |-> lane_llr_first == (out_index == '0))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_out_last :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid |-> lane_llr_last == (out_index + K_W'(1) == out_pairs))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_out_continues :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      lane_llr_valid && !lane_llr_last |=> lane_llr_valid)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  a_out_known :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !$isunknown(
      {lane_llr_valid, lane_disp_ready, lane_disp_empty}
  ))
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

  // path metrics along the lane
  a_ped_grows :
  assert property (@(posedge clk) disable iff (!chk_rst_n) ped_error == '0)
  else anp_search_chk_pkg::assertion_failed($sformatf("%m"));

endmodule
