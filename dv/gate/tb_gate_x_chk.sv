module tb_gate_x_chk #(
    parameter int unsigned USER_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_chan_tready,
    input logic              s_samp_tready,
    input logic              s_prior_tready,
    input logic              m_out_tvalid,
    input logic              m_out_tlast,
    input logic [USER_W-1:0] m_out_tuser,
    input logic              pready,
    input logic              pslverr,
    input logic              irq
);

  localparam int NUM_CONTROLS = 9;

  typedef enum int {
    CHAN_READY,
    SAMP_READY,
    PRIOR_READY,
    OUT_VALID,
    OUT_LAST,
    OUT_USER,
    APB_READY,
    APB_ERROR,
    IRQ
  } control_e;

  logic [NUM_CONTROLS-1:0] unknown;
  longint unsigned cycle;
  longint unsigned checked_cycles;
  longint unsigned unknown_cycles;
  longint unsigned unknown_count[NUM_CONTROLS];
  longint unsigned first_unknown[NUM_CONTROLS];

  assign unknown[CHAN_READY]  = $isunknown(s_chan_tready);
  assign unknown[SAMP_READY]  = $isunknown(s_samp_tready);
  assign unknown[PRIOR_READY] = $isunknown(s_prior_tready);
  assign unknown[OUT_VALID]   = $isunknown(m_out_tvalid);
  assign unknown[OUT_LAST]    = $isunknown(m_out_tlast);
  assign unknown[OUT_USER]    = $isunknown(m_out_tuser);
  assign unknown[APB_READY]   = $isunknown(pready);
  assign unknown[APB_ERROR]   = $isunknown(pslverr);
  assign unknown[IRQ]         = $isunknown(irq);

  // every cycle from the first one after reset is released
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) unknown == '0)
  else $error("cycle %0d: unknown control output:%s", cycle, unknown_names($sampled(unknown)));

  function automatic string unknown_names(input logic [NUM_CONTROLS-1:0] flags);
    string names = "";
    control_e control;
    for (int n = 0; n < NUM_CONTROLS; n++) begin
      control = control_e'(n);
      if (flags[n]) names = {names, " ", control.name()};
    end
    return names;
  endfunction

  // counted on the values the assertion samples
  always @(posedge clk) begin
    cycle++;
    if ($sampled(rst_n) === 1'b1) begin
      checked_cycles++;
      if ($sampled(unknown) != '0) unknown_cycles++;
      for (int n = 0; n < NUM_CONTROLS; n++) begin
        if ($sampled(unknown[n])) begin
          if (unknown_count[n] == 0) first_unknown[n] = cycle;
          unknown_count[n]++;
        end
      end
    end
  end

  final begin
    control_e control;
    for (int n = 0; n < NUM_CONTROLS; n++) begin
      control = control_e'(n);
      if (unknown_count[n] != 0) begin
        $display("X check: %s unknown in %0d cycles, first at cycle %0d", control.name(),
                 unknown_count[n], first_unknown[n]);
      end
    end
    $display("X check: %0d cycles checked, %0d with an unknown control output", checked_cycles,
             unknown_cycles);
  end

endmodule
