module anp_top_cov
  import anp_pkg::*;
#(
    parameter int unsigned NUM_LANES = NUM_LANES_DEF,
    parameter int unsigned KMAX = KMAX_DEF
) (
    input logic clk,
    input logic rst_n,

    // framing on s_chan
    input logic frame_early_tlast,
    input logic frame_missing_tlast,
    input logic frame_flag_mismatch,
    input logic frame_last_group_flag,
    input logic frame_stale_beat,
    input logic frame_switch_job,
    input logic frame_drop,

    // framing on s_samp
    input logic rot_drop_beat,
    input logic rot_skip,
    input logic rot_issue_re,
    input logic rot_tlast,
    input logic rot_last_by_count,
    input logic rot_pad_issue,
    input logic rot_zero_group,

    // registers
    input logic commit_refuse,
    input logic stats_overflow,
    input logic apb_error,
    input logic irq,

    // vectors into dispatch
    input logic rot_disp_valid,
    input logic disp_rot_ready,
    input vec_t rot_disp_vec,

    // lanes
    input logic [NUM_LANES-1:0] disp_lane_valid,
    input logic [NUM_LANES-1:0] lane_disp_ready,
    input logic [NUM_LANES-1:0] lane_disp_empty,

    // output stream
    input logic m_out_tvalid,
    input logic m_out_tready,
    input logic [OUT_USER_W-1:0] m_out_tuser
);

  localparam int USER_SAT = 8;
  localparam int USER_CLIPPED = 9;
  localparam int USER_PAD = 10;

  logic vec_take;
  logic out_take;
  vctx_t ctx;
  logic [1:0] lane_take;

  assign vec_take = rot_disp_valid && disp_rot_ready && !rot_disp_vec.ctx.pad;
  assign out_take = m_out_tvalid && m_out_tready;
  assign ctx = rot_disp_vec.ctx;
  assign lane_take = 2'(disp_lane_valid & lane_disp_ready);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // s_chan framing rows
  c_chan_tlast_early :
  cover property (frame_early_tlast);
  c_chan_tlast_missing :
  cover property (frame_missing_tlast);
  c_chan_last_group_early :
  cover property (frame_flag_mismatch && frame_last_group_flag);
  c_chan_last_group_missing :
  cover property (frame_flag_mismatch && !frame_last_group_flag);
  c_chan_old_slot :
  cover property (frame_stale_beat);
  c_chan_slot_change :
  cover property (frame_switch_job);
  c_chan_slot_change_in_drop :
  cover property (frame_switch_job && frame_drop);

  // s_samp framing rows
  c_samp_old_slot :
  cover property (rot_drop_beat);
  c_samp_job_skipped :
  cover property (rot_skip);
  c_samp_tlast_early :
  cover property (rot_issue_re && rot_tlast && !rot_last_by_count);
  c_samp_tlast_missing :
  cover property (rot_issue_re && !rot_tlast && rot_last_by_count);
  c_samp_slot_change_pad :
  cover property (rot_pad_issue);
  c_group_beyond_count :
  cover property (rot_issue_re && rot_zero_group);

  // registers and statistics
  c_commit_refused :
  cover property (commit_refuse);
  c_stats_overflow :
  cover property (stats_overflow);
  c_apb_error :
  cover property (apb_error);
  c_irq_rise :
  cover property (!irq ##1 irq);

  // job settings reaching the search
  c_k1 :
  cover property (vec_take && ctx.k == K_W'(1));
  c_kmax :
  cover property (vec_take && ctx.k == K_W'(KMAX));
  c_narrow :
  cover property (vec_take && ctx.narrow);

  // one label per point, because verilator merges the points of a generate loop
  c_layers_1 :
  cover property (vec_take && ctx.layers == LAYERS_W'(1));
  c_layers_2 :
  cover property (vec_take && ctx.layers == LAYERS_W'(2));
  c_layers_3 :
  cover property (vec_take && ctx.layers == LAYERS_W'(3));
  c_layers_4 :
  cover property (vec_take && ctx.layers == LAYERS_W'(4));

  // modulation at each detection index
  c_index0_qpsk :
  cover property (vec_take && ctx.layers > LAYERS_W'(0) && ctx.modulation[0] == MOD_QPSK);
  c_index0_qam16 :
  cover property (vec_take && ctx.layers > LAYERS_W'(0) && ctx.modulation[0] == MOD_QAM16);
  c_index0_qam64 :
  cover property (vec_take && ctx.layers > LAYERS_W'(0) && ctx.modulation[0] == MOD_QAM64);
  c_index0_qam256 :
  cover property (vec_take && ctx.layers > LAYERS_W'(0) && ctx.modulation[0] == MOD_QAM256);
  c_index1_qpsk :
  cover property (vec_take && ctx.layers > LAYERS_W'(1) && ctx.modulation[1] == MOD_QPSK);
  c_index1_qam16 :
  cover property (vec_take && ctx.layers > LAYERS_W'(1) && ctx.modulation[1] == MOD_QAM16);
  c_index1_qam64 :
  cover property (vec_take && ctx.layers > LAYERS_W'(1) && ctx.modulation[1] == MOD_QAM64);
  c_index1_qam256 :
  cover property (vec_take && ctx.layers > LAYERS_W'(1) && ctx.modulation[1] == MOD_QAM256);
  c_index2_qpsk :
  cover property (vec_take && ctx.layers > LAYERS_W'(2) && ctx.modulation[2] == MOD_QPSK);
  c_index2_qam16 :
  cover property (vec_take && ctx.layers > LAYERS_W'(2) && ctx.modulation[2] == MOD_QAM16);
  c_index2_qam64 :
  cover property (vec_take && ctx.layers > LAYERS_W'(2) && ctx.modulation[2] == MOD_QAM64);
  c_index2_qam256 :
  cover property (vec_take && ctx.layers > LAYERS_W'(2) && ctx.modulation[2] == MOD_QAM256);
  c_index3_qpsk :
  cover property (vec_take && ctx.layers > LAYERS_W'(3) && ctx.modulation[3] == MOD_QPSK);
  c_index3_qam16 :
  cover property (vec_take && ctx.layers > LAYERS_W'(3) && ctx.modulation[3] == MOD_QAM16);
  c_index3_qam64 :
  cover property (vec_take && ctx.layers > LAYERS_W'(3) && ctx.modulation[3] == MOD_QAM64);
  c_index3_qam256 :
  cover property (vec_take && ctx.layers > LAYERS_W'(3) && ctx.modulation[3] == MOD_QAM256);

  // lanes
  c_lane0_take :
  cover property (lane_take[0]);
  c_lane1_take :
  cover property (lane_take[1]);
  c_lanes_all_busy :
  cover property (lane_disp_empty == '0);

  // output stream
  c_pad_re :
  cover property (out_take && m_out_tuser[USER_PAD]);
  c_ped_saturated :
  cover property (out_take && m_out_tuser[USER_SAT]);
  c_llr_clipped :
  cover property (out_take && m_out_tuser[USER_CLIPPED]);
  c_out_stall :
  cover property (m_out_tvalid && !m_out_tready);

endmodule
