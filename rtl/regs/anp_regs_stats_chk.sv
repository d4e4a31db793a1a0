module anp_regs_stats_chk #(
    parameter  int DEPTH      = anp_pkg::STATS_DEPTH,
    parameter  int JOB_ID_W   = anp_pkg::JOB_ID_W,
    parameter  int CLIP_CNT_W = anp_pkg::STAT_CNT_W,
    parameter  int STAT_CNT_W = anp_pkg::STAT_CNT_W,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pack_stats_valid,
    input logic                  apb_stats_pop,
    input logic                  push,
    input logic                  pop,
    input logic                  stats_apb_valid,
    input logic [  JOB_ID_W-1:0] stats_apb_job_id,
    input logic [CLIP_CNT_W-1:0] stats_apb_clip,
    input logic [STAT_CNT_W-1:0] stats_apb_sat,
    input logic                  stats_irq_overflow,
    input logic [   COUNT_W-1:0] count_q
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  logic full;
  logic empty;

  assign full  = (count_q == COUNT_W'(DEPTH));
  assign empty = (count_q == '0);

  // occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!chk_rst_n) count_q <= COUNT_W'(DEPTH));

  a_count_step :
  assert property (@(posedge clk) disable iff (!chk_rst_n) ##1 count_q == $past(
      count_q
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  a_reset_empty :
  assert property (@(posedge clk) !chk_rst_n |-> empty);

  // push and pop
  a_push_offer :
  assert property (@(posedge clk) disable iff (!chk_rst_n) push |-> pack_stats_valid);

  a_push_taken :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pack_stats_valid && !full |-> push);

  a_push_full_with_pop :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      pack_stats_valid && full && apb_stats_pop |-> push && pop);

  a_overflow :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      stats_irq_overflow == (pack_stats_valid && full && !apb_stats_pop));

  a_pop_taken :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pop == (apb_stats_pop && !empty));

  // head
  a_head_valid :
  assert property (@(posedge clk) disable iff (!chk_rst_n) stats_apb_valid == !empty);

  a_empty_head_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      empty |-> stats_apb_job_id == '0 && stats_apb_clip == '0 && stats_apb_sat == '0);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !empty && !pop |=> $stable(
      stats_apb_job_id
  ) && $stable(
      stats_apb_clip
  ) && $stable(
      stats_apb_sat
  ));

  c_full_push_pop :
  cover property (@(posedge clk) disable iff (!chk_rst_n) full && push && pop);

  c_overflow :
  cover property (@(posedge clk) disable iff (!chk_rst_n) stats_irq_overflow);

endmodule
