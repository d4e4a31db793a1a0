module anp_regs_chk
  import anp_pkg::*;
#(
    parameter int IRQ_W = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  enable_q,
    input logic                  configured_q,
    input logic                  armed_q,
    input cfg_t                  pending_q,
    input cfg_t                  active_q,
    input logic                  commit_accept,
    input logic                  commit_refuse,
    input logic                  ingest_regs_job_start,
    input logic [  JOB_ID_W-1:0] regs_ingest_job_id,
    input cfg_t                  regs_ingest_cfg,
    input logic                  regs_ingest_enable,
    input logic                  regs_rot_enable,
    input logic [     IRQ_W-1:0] irq_status_q,
    input logic [     IRQ_W-1:0] irq_enable_q,
    input logic                  irq
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int IRQ_CFG_TAKEN = 0;
  localparam int IRQ_COMMIT_ERR = 2;

  // apb completer
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !(pready && !pwrite) |-> prdata == '0);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n) pslverr |-> prdata == '0);

  // through reset and at the first edge after it
  a_not_ready_in_reset :
  assert property (@(posedge clk) !chk_rst_n |-> !pready);

  // arm
  a_armed_by_commit :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_accept |=> armed_q);

  a_armed_cleared_at_start :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      armed_q && ingest_regs_job_start && !commit_accept |=> !armed_q);

  a_armed_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) armed_q && !ingest_regs_job_start |=> armed_q);

  a_disarmed_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !armed_q && !commit_accept |=> !armed_q);

  a_configured_sticky :
  assert property (@(posedge clk) disable iff (!chk_rst_n) configured_q |=> configured_q);

  a_configured_armed :
  assert property (@(posedge clk) disable iff (!chk_rst_n) armed_q |-> configured_q);

  // configuration sets
  a_pending_only_by_commit :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !commit_accept |=> $stable(pending_q));

  a_refused_keeps_pending :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_refuse |=> $stable(pending_q));

  a_refused_keeps_arm :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      commit_refuse && !ingest_regs_job_start |=> $stable(
      armed_q
  ));

  a_refused_flagged :
  assert property (@(posedge clk) disable iff (!chk_rst_n) commit_refuse |=> irq_status_q[IRQ_COMMIT_ERR]);

  a_active_taken :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      armed_q && ingest_regs_job_start |=> active_q == $past(
      pending_q
  ) && irq_status_q[IRQ_CFG_TAKEN]);

  a_active_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      !(armed_q && ingest_regs_job_start) |=> $stable(
      active_q
  ));

  a_offered_cfg :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      regs_ingest_cfg == (armed_q ? pending_q : active_q));

  // job id
  a_job_id_step :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      ingest_regs_job_start |=> regs_ingest_job_id == $past(
      regs_ingest_job_id
  ) + 1'b1);

  a_job_id_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !ingest_regs_job_start |=> $stable(
      regs_ingest_job_id
  ));

  // enables and interrupt
  a_ingest_enable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      regs_ingest_enable == (enable_q && configured_q));

  a_rot_enable :
  assert property (@(posedge clk) disable iff (!chk_rst_n) regs_rot_enable == enable_q);

  a_irq :
  assert property (@(posedge clk) disable iff (!chk_rst_n) irq == |(irq_status_q & irq_enable_q));

  c_commit_at_start :
  cover property (@(posedge clk) disable iff (!chk_rst_n) commit_accept && ingest_regs_job_start && armed_q);

  c_refused_at_start :
  cover property (@(posedge clk) disable iff (!chk_rst_n) commit_refuse && ingest_regs_job_start);

endmodule
