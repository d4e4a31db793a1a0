module anp_regs_stats #(
    parameter  int DEPTH      = anp_pkg::STATS_DEPTH,
    parameter  int JOB_ID_W   = anp_pkg::JOB_ID_W,
    parameter  int CLIP_CNT_W = anp_pkg::STAT_CNT_W,
    parameter  int STAT_CNT_W = anp_pkg::STAT_CNT_W,
    localparam int POINTER_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  pack_stats_valid,
    input  logic [  JOB_ID_W-1:0] pack_stats_job_id,
    input  logic [CLIP_CNT_W-1:0] pack_stats_clip,
    input  logic [STAT_CNT_W-1:0] pack_stats_sat,
    input  logic                  apb_stats_pop,
    output logic                  stats_apb_valid,
    output logic [  JOB_ID_W-1:0] stats_apb_job_id,
    output logic [CLIP_CNT_W-1:0] stats_apb_clip,
    output logic [STAT_CNT_W-1:0] stats_apb_sat,
    output logic                  stats_irq_overflow
);

  typedef struct packed {
    logic [JOB_ID_W-1:0]   job_id;
    logic [CLIP_CNT_W-1:0] clip;
    logic [STAT_CNT_W-1:0] sat;
  } entry_t;

  entry_t                 entries_q       [DEPTH];
  entry_t                 push_entry;
  entry_t                 head_entry;
  logic   [POINTER_W-1:0] write_pointer_q;
  logic   [POINTER_W-1:0] read_pointer_q;
  logic   [  COUNT_W-1:0] count_q;
  logic                   full;
  logic                   empty;
  logic                   push;
  logic                   pop;

  // a full fifo still takes a push in the cycle of a pop, unlike anp_fifo
  assign full = (count_q == COUNT_W'(DEPTH));
  assign empty = (count_q == '0);
  assign pop = apb_stats_pop && !empty;
  assign push = pack_stats_valid && (!full || pop);
  assign stats_irq_overflow = pack_stats_valid && full && !pop;

  assign push_entry = '{job_id: pack_stats_job_id, clip: pack_stats_clip, sat: pack_stats_sat};

  // storage
  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (push && (write_pointer_q == POINTER_W'(index))) begin
        entries_q[index] <= push_entry;
      end
    end
  end

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= (read_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // head, zero when empty
  assign head_entry = empty ? '0 : entries_q[read_pointer_q];

  assign stats_apb_valid = !empty;
  assign stats_apb_job_id = head_entry.job_id;
  assign stats_apb_clip = head_entry.clip;
  assign stats_apb_sat = head_entry.sat;

endmodule
