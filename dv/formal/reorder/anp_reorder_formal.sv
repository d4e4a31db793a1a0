module anp_reorder_formal
  import anp_pkg::*;
#(
    parameter int NUM_LANES = 2,
    parameter int DEPTH = 2,
    parameter int LANE_LATENCY = 4,
    parameter int READY_GAP = 3,
    parameter int KMAX = 4,
    localparam int TAG_W = $clog2(NUM_LANES * DEPTH + 3),
    localparam int COUNT_W = TAG_W + 1,
    localparam int AGE_W = $clog2(LANE_LATENCY + 1),
    localparam int AHEAD = NUM_LANES * DEPTH + 2,
    localparam int BOUND = LANE_LATENCY + 3 + AHEAD * READY_GAP,
    localparam int WAIT_W = $clog2(BOUND + 2)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rot_valid_in,
    input logic [      K_W-1:0] rot_k_in,
    input logic [NUM_LANES-1:0] lane_ready_in,
    input logic [NUM_LANES-1:0] lane_done_in,
    input logic                 pack_ready_in,
    input logic                 watch_in
);

  logic                                                  rot_disp_valid;
  logic                                                  disp_rot_ready;
  vec_t                                                  rot_disp_vec;
  logic    [NUM_LANES-1:0]                               disp_lane_valid;
  vec_t                                                  disp_lane_vec;
  logic    [NUM_LANES-1:0]                               lane_disp_ready;
  logic    [NUM_LANES-1:0]                               lane_disp_empty;
  logic    [NUM_LANES-1:0]                               llr_disp_valid;
  result_t [NUM_LANES-1:0]                               llr_disp_res;
  logic    [NUM_LANES-1:0][ NUM_BITS-1:0][LLR_W_DEF-1:0] llr_disp_llr;
  logic                                                  disp_pack_valid;
  logic                                                  pack_disp_ready;
  result_t                                               disp_pack_res;
  // the proof follows the job id alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ NUM_BITS-1:0][LLR_W_DEF-1:0]                disp_pack_llr;
  /* verilator lint_on UNUSEDSIGNAL */

  anp_dispatch #(
      .NUM_LANES        (NUM_LANES),
      .RESULT_FIFO_DEPTH(DEPTH)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_disp_valid (rot_disp_valid),
      .disp_rot_ready (disp_rot_ready),
      .rot_disp_vec   (rot_disp_vec),
      .disp_lane_valid(disp_lane_valid),
      .disp_lane_vec  (disp_lane_vec),
      .lane_disp_ready(lane_disp_ready),
      .lane_disp_empty(lane_disp_empty),
      .llr_disp_valid (llr_disp_valid),
      .llr_disp_res   (llr_disp_res),
      .llr_disp_llr   (llr_disp_llr),
      .disp_pack_valid(disp_pack_valid),
      .pack_disp_ready(pack_disp_ready),
      .disp_pack_res  (disp_pack_res),
      .disp_pack_llr  (disp_pack_llr)
  );

  assign llr_disp_llr = '0;

`ifdef FORMAL
  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end
`endif

  // sequence numbers
  logic               accept;
  logic               out_fire;
  logic [  TAG_W-1:0] accept_seq_q;
  logic [  TAG_W-1:0] release_seq_q;
  logic [COUNT_W-1:0] outstanding_q;
  logic [  TAG_W-1:0] out_tag;

  assign accept   = rot_disp_valid && disp_rot_ready;
  assign out_fire = disp_pack_valid && pack_disp_ready;
  assign out_tag  = disp_pack_res.job_id[TAG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
    end else if (accept) begin
      accept_seq_q <= accept_seq_q + TAG_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_seq_q <= '0;
    end else if (out_fire) begin
      release_seq_q <= release_seq_q + TAG_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (accept != out_fire) begin
      outstanding_q <= accept ? outstanding_q + COUNT_W'(1) : outstanding_q - COUNT_W'(1);
    end
  end

  // rotation side, held until taken
  logic           rot_valid_q;
  logic [K_W-1:0] rot_k_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_q <= 1'b0;
      rot_k_q     <= '0;
    end else begin
      rot_valid_q <= rot_disp_valid && !disp_rot_ready;
      rot_k_q     <= rot_disp_vec.ctx.k;
    end
  end

  assign rot_disp_valid = rot_valid_in || rot_valid_q;

  always_comb begin
    rot_disp_vec = '0;
    rot_disp_vec.ctx.k = rot_valid_q ? rot_k_q : rot_k_in;
    rot_disp_vec.ctx.job_id = JOB_ID_W'(accept_seq_q);
  end

  assume property (@(posedge clk) !rot_valid_in || (rot_k_in >= K_W'(1) && rot_k_in <= K_W'(KMAX)));

  // lanes, in order with a latency of 1 to LANE_LATENCY cycles
  logic [NUM_LANES-1:0][$clog2(DEPTH+1)-1:0] lane_count_q;
  logic [NUM_LANES-1:0][DEPTH-1:0][TAG_W-1:0] lane_tag_q;
  logic [NUM_LANES-1:0][DEPTH-1:0][AGE_W-1:0] lane_age_q;
  logic [NUM_LANES-1:0] lane_overflow;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [$clog2(DEPTH+1)-1:0] count_after_pop;

    assign lane_disp_ready[lane] = lane_ready_in[lane];
    assign lane_disp_empty[lane] = (lane_count_q[lane] == '0);
    assign llr_disp_valid[lane] = (lane_count_q[lane] != '0)
        && (lane_done_in[lane] || lane_age_q[lane][0] == AGE_W'(LANE_LATENCY - 1));
    assign count_after_pop = lane_count_q[lane] - $bits(count_after_pop)'(llr_disp_valid[lane]);
    assign lane_overflow[lane] = disp_lane_valid[lane] && (lane_count_q[lane] == $bits(
        count_after_pop
    )'(DEPTH)) && !llr_disp_valid[lane];

    always_comb begin
      llr_disp_res[lane] = '0;
      llr_disp_res[lane].job_id = JOB_ID_W'(lane_tag_q[lane][0]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_count_q[lane] <= '0;
        lane_tag_q[lane]   <= '0;
        lane_age_q[lane]   <= '0;
      end else begin
        for (int slot = 0; slot < DEPTH; slot++) begin
          logic [$clog2(DEPTH+1)-1:0] source;
          source = $bits(source)'(slot) + $bits(source)'(llr_disp_valid[lane]);
          if (32'(source) < DEPTH && source < lane_count_q[lane]) begin
            lane_tag_q[lane][slot] <= lane_tag_q[lane][source];
            lane_age_q[lane][slot] <= lane_age_q[lane][source] + AGE_W'(1);
          end
          if (disp_lane_valid[lane] && $bits(source)'(slot) == count_after_pop) begin
            lane_tag_q[lane][slot] <= disp_lane_vec.ctx.job_id[TAG_W-1:0];
            lane_age_q[lane][slot] <= '0;
          end
        end
        lane_count_q[lane] <= count_after_pop + $bits(count_after_pop)'(disp_lane_valid[lane]);
      end
    end
  end

  // output ready at least once every READY_GAP cycles
  logic [$clog2(READY_GAP+1)-1:0] idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      idle_q <= pack_ready_in ? '0 : idle_q + 1'b1;
    end
  end

  assign pack_disp_ready = pack_ready_in;

  assume property (@(posedge clk) !rst_n || pack_ready_in || 32'(idle_q) < READY_GAP - 1);

  // one watched vector at a time, picked freely
  logic              watch_q;
  logic [ TAG_W-1:0] watch_tag_q;
  logic [WAIT_W-1:0] watch_wait_q;
  logic              watch_done;

  assign watch_done = watch_q && out_fire && (out_tag == watch_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      watch_tag_q  <= '0;
      watch_wait_q <= '0;
    end else if (watch_done) begin
      watch_q <= 1'b0;
    end else if (watch_q) begin
      if (watch_wait_q != '1) begin
        watch_wait_q <= watch_wait_q + WAIT_W'(1);
      end
    end else if (accept && watch_in) begin
      watch_q      <= 1'b1;
      watch_tag_q  <= accept_seq_q;
      watch_wait_q <= WAIT_W'(1);
    end
  end

  // counts and pointers inside the dispatcher, which make the proof inductive
  localparam int ORDER_DEPTH = NUM_LANES * DEPTH;
  localparam int ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int ADDR_W = $clog2(DEPTH);

  logic [COUNT_W-1:0] held_total;
  logic [COUNT_W-1:0] order_total;
  logic [NUM_LANES-1:0] lane_consistent;
  logic order_consistent;
  logic lanes_ordered;

  always_comb begin
    held_total = COUNT_W'(u_dut.read_valid_q) + COUNT_W'(u_dut.u_out.count_q);
    order_total = '0;
    lanes_ordered = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      held_total = held_total + COUNT_W'(DEPTH) - COUNT_W'(u_dut.credit_q[lane]);
      order_total = order_total + COUNT_W'(lane_count_q[lane]) + COUNT_W'(u_dut.stored_q[lane]);
      lane_consistent[lane] = (32'(u_dut.credit_q[lane]) + 32'(lane_count_q[lane])
          + 32'(u_dut.stored_q[lane]) == DEPTH)
          && (u_dut.write_ptr_q[lane] - u_dut.read_ptr_q[lane]
          == ADDR_W'(u_dut.stored_q[lane]));
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (slot < 32'(lane_count_q[lane])) begin
          if (32'(lane_age_q[lane][slot]) >= LANE_LATENCY) begin
            lanes_ordered = 1'b0;
          end
          if (slot > 0 && lane_age_q[lane][slot] >= lane_age_q[lane][slot-1]) begin
            lanes_ordered = 1'b0;
          end
        end
      end
    end
    order_consistent = (u_dut.g_order.u_order.write_ptr_q - u_dut.g_order.u_order.read_ptr_q
        == ORDER_PTR_W'(u_dut.g_order.u_order.count_q))
        && (u_dut.u_out.write_ptr_q - u_dut.u_out.read_ptr_q == 1'(u_dut.u_out.count_q))
        && (32'(u_dut.read_valid_q) + 32'(u_dut.u_out.count_q) <= 2);
    if (u_dut.head_valid && lane_count_q[u_dut.head_lane] == '0
        && u_dut.stored_q[u_dut.head_lane] == '0) begin
      order_consistent = 1'b0;
    end
  end

  a_seq_count :
  assert property (@(posedge clk) !rst_n || accept_seq_q - release_seq_q == TAG_W'(outstanding_q));

  a_held_count :
  assert property (@(posedge clk) !rst_n || held_total == outstanding_q);

  a_order_count :
  assert property (@(posedge clk) !rst_n || 32'(u_dut.g_order.u_order.count_q) == 32'(order_total));

  a_lane_count :
  assert property (@(posedge clk) !rst_n || lane_consistent == '1);

  a_order_lanes :
  assert property (@(posedge clk) !rst_n || order_consistent);

  a_lane_ages :
  assert property (@(posedge clk) !rst_n || lanes_ordered);

  // properties
  a_order :
  assert property (@(posedge clk) !rst_n || !disp_pack_valid || out_tag == release_seq_q);

  a_no_extra :
  assert property (@(posedge clk) !rst_n || !disp_pack_valid || outstanding_q != '0);

  a_outstanding_bounded :
  assert property (@(posedge clk) !rst_n || 32'(outstanding_q) <= AHEAD);

  a_lane_room :
  assert property (@(posedge clk) !rst_n || lane_overflow == '0);

  a_latency :
  assert property (@(posedge clk) !rst_n || !watch_q || 32'(watch_wait_q) <= BOUND);

  // reachability
  c_full :
  cover property (@(posedge clk) rst_n && 32'(outstanding_q) == AHEAD);

  c_slow_watch :
  cover property (@(posedge clk) rst_n && watch_done && 32'(watch_wait_q) >= BOUND - 2);

endmodule
