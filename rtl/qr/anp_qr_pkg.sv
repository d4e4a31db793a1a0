package anp_qr_pkg;

  import anp_pkg::*;

  // working matrix, row index of 12 or 16 rows
  localparam int unsigned ROW_W = 4;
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

  // the two sizes the units are written for
  function automatic bit layers_max_valid(input int unsigned layers_max);
    return (layers_max == NUM_LAYERS) || (layers_max == NUM_LAYERS_MAX);
  endfunction

  // bits of a job's layer count, 1 to 4 or 1 to 8
  function automatic int unsigned layer_count_width(input int unsigned layers_max);
    return $clog2(layers_max + 1);
  endfunction

  // group state handed from the scaling to the first step and on from step to step,
  // the ped unit on top only with 1024-qam
  function automatic int unsigned step_ctx_width(input bit qam1024, input int unsigned layers_max);
    return $bits(mtag_t) + layer_count_width(layers_max) + EXP_W + NSM_W + NSE_W +
        layers_max * (1 + NORM_W + BIAS_W) + (qam1024 ? PU_W : 0);
  endfunction

  // results of one column step
  function automatic int unsigned step_res_width(input int unsigned layers_max);
    return NUM_ANT * CPLX_W + R_W + layers_max * CPLX_W + perm_width(layers_max) + BETA_W + RHO_W;
  endfunction

endpackage
