// stands in for anp_top, so that tb_top runs unchanged around the netlist (anp_top_netlist)
module anp_top
  import anp_pkg::*;
#(
    parameter int unsigned NUM_LANES = NUM_LANES_DEF,
    parameter bit SOFT_OUTPUT = SOFT_OUTPUT_DEF,
    parameter bit QAM256 = QAM256_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter int unsigned KMAX = KMAX_DEF,
    parameter int unsigned LLR_W = LLR_W_DEF,
    parameter int unsigned GROUPS_PER_BANK = GROUPS_PER_BANK_DEF,
    parameter int unsigned LAYERS_MAX = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    localparam int unsigned OUT_BITS = out_bits(QAM1024, LAYERS_MAX),
    localparam int unsigned OUT_DATA_W = SOFT_OUTPUT ? OUT_BITS * LLR_W + OUT_BITS : OUT_BITS,
    localparam int unsigned PRIOR_DATA_W = prior_data_width(QAM1024, LAYERS_MAX, LLR_W)
) (
    input logic clk,
    input logic rst_n,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input  logic [CHAN_DATA_W-1:0] s_chan_tdata,
    input  logic [CHAN_USER_W-1:0] s_chan_tuser,
    input  logic                   s_chan_tlast,
    input  logic                   s_chan_tvalid,
    output logic                   s_chan_tready,

    input  logic [SAMP_DATA_W-1:0] s_samp_tdata,
    input  logic [SAMP_USER_W-1:0] s_samp_tuser,
    input  logic                   s_samp_tlast,
    input  logic                   s_samp_tvalid,
    output logic                   s_samp_tready,

    input  logic [PRIOR_DATA_W-1:0] s_prior_tdata,
    input  logic [      SLOT_W-1:0] s_prior_tuser,
    input  logic                    s_prior_tlast,
    input  logic                    s_prior_tvalid,
    output logic                    s_prior_tready,

    output logic [OUT_DATA_W-1:0] m_out_tdata,
    output logic [OUT_USER_W-1:0] m_out_tuser,
    output logic                  m_out_tlast,
    output logic                  m_out_tvalid,
    input  logic                  m_out_tready,

    output logic irq
);

  // the build is fixed at synthesis, and the BUILD register read of every case checks it
  anp_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .s_chan_tdata(s_chan_tdata),
      .s_chan_tuser(s_chan_tuser),
      .s_chan_tlast(s_chan_tlast),
      .s_chan_tvalid(s_chan_tvalid),
      .s_chan_tready(s_chan_tready),
      .s_samp_tdata(s_samp_tdata),
      .s_samp_tuser(s_samp_tuser),
      .s_samp_tlast(s_samp_tlast),
      .s_samp_tvalid(s_samp_tvalid),
      .s_samp_tready(s_samp_tready),
      .s_prior_tdata(s_prior_tdata),
      .s_prior_tuser(s_prior_tuser),
      .s_prior_tlast(s_prior_tlast),
      .s_prior_tvalid(s_prior_tvalid),
      .s_prior_tready(s_prior_tready),
      .m_out_tdata(m_out_tdata),
      .m_out_tuser(m_out_tuser),
      .m_out_tlast(m_out_tlast),
      .m_out_tvalid(m_out_tvalid),
      .m_out_tready(m_out_tready),
      .irq(irq)
  );

endmodule
