package anp_qr_pkg;

  import anp_pkg::*;

  // working matrix
  localparam int unsigned NUM_ROWS = NUM_ANT + NUM_LAYERS;
  localparam int unsigned ROW_W = $clog2(NUM_ROWS);
  localparam int unsigned A24_W = 24;
  localparam int unsigned NOISE_ROW_W = 22;

  // exact column norms and bias terms
  localparam int unsigned NORM_W = 39;
  localparam int unsigned BIAS_W = 31;
  localparam int unsigned POWER_W = 35;

  // reciprocal square root result, y below 2^17 and s in -3 to 17
  localparam int unsigned Y_W = 17;
  localparam int unsigned S_W = 6;

  // pivot norms below this are null columns
  localparam int unsigned NULL_NORM = 1024;

  // extra fraction bits of t, the r that the 1024-qam projection takes. At most
  // 2, so that t still fits the 18-bit operand that carries a in pass 1.
  localparam int unsigned T_EXTRA_BITS = 2;

  function automatic int unsigned t_extra_bits(input bit qam1024);
    return qam1024 ? T_EXTRA_BITS : 0;
  endfunction

  typedef struct packed {
    logic signed [A_W-1:0] im;
    logic signed [A_W-1:0] re;
  } cplxa_t;

  // one row of the working matrix, all layers
  typedef cplxa_t [NUM_LAYERS-1:0] row_t;

  // group state out of the scaling
  typedef struct packed {
    mtag_t tag;
    logic [LAYERS_W-1:0] layers;
    logic signed [EXP_W-1:0] exponent;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [PU_W-1:0] ped_unit;
    logic [NUM_LAYERS-1:0] remaining;
    logic [NUM_LAYERS-1:0][NORM_W-1:0] nu;
    logic [NUM_LAYERS-1:0][BIAS_W-1:0] bias;
  } qr_ctx_t;

  // group state handed from step to step
  typedef struct packed {
    mtag_t tag;
    logic [LAYERS_W-1:0] layers;
    logic signed [EXP_W-1:0] exponent;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic [NUM_LAYERS-1:0] remaining;
    logic [NUM_LAYERS-1:0][NORM_W-1:0] nu;
    logic [NUM_LAYERS-1:0][BIAS_W-1:0] bias;
  } step_ctx_t;

  // step state bits of a build, the ped unit on top only with 1024-qam
  function automatic int unsigned step_ctx_width(input bit qam1024);
    return $bits(step_ctx_t) + (qam1024 ? PU_W : 0);
  endfunction

  // results of one column step, r by layer
  typedef struct packed {
    cplx16_t [NUM_ANT-1:0] q;
    logic [R_W-1:0] r_diag;
    cplx16_t [NUM_LAYERS-1:0] r_layer;
    logic [PERM_W-1:0] perm;
    logic [BETA_W-1:0] beta;
    logic [RHO_W-1:0] rho;
  } qr_res_t;

  typedef qr_res_t [NUM_LAYERS-1:0] qr_res_all_t;

endpackage
