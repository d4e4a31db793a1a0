module anp_prior_map
  import anp_pkg::*;
#(
    parameter  bit QAM1024      = QAM1024_DEF,
    parameter  int LAYERS_MAX   = LAYERS_MAX_DEF,
    parameter  int LLR_W        = LLR_W_DEF,
    localparam int ROWS         = LAYERS_MAX / 2,
    localparam int LAYER_SLOTS  = layer_bits(QAM1024),
    localparam int SLOTS        = out_bits(QAM1024, LAYERS_MAX),
    localparam int AXIS_BITS    = QAM1024 ? AXIS_BITS_MAX : AXIS_BITS_MAX - 1,
    localparam int PERM_WIDTH   = perm_width(LAYERS_MAX),
    localparam int LAYERS_WIDTH = $clog2(LAYERS_MAX + 1)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      rot_map_valid,
    input  logic                                                      rot_map_phase,
    input  logic    [       SLOTS-1:0][     LLR_W-1:0]                rot_map_code,
    input  logic    [LAYERS_WIDTH-1:0]                                rot_map_layers,
    input  logic    [  LAYERS_MAX-1:0][PERM_WIDTH-1:0]                rot_map_perm,
    input  mod_e    [  LAYERS_MAX-1:0]                                rot_map_modulation,
    input  logic                                                      rot_map_bit_order,
    input  logic    [        WM_W-1:0]                                rot_map_wm,
    output logic                                                      map_rot_valid,
    output bprior_t [  LAYERS_MAX-1:0][           1:0][AXIS_BITS-1:0] map_rot_prior
);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_build_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  localparam int MAG_W = LLR_W - 1;
  localparam int PROD_W = MAG_W + WM_W;
  localparam int ROUND_BITS = WM_FRAC;

  typedef struct packed {
    logic neg;
    logic [MAG_W-1:0] mag;
  } code_mag_t;

  logic valid_q;
  logic phase_q;
  logic [WM_W-1:0] wm_q;
  code_mag_t [ROWS-1:0][1:0][AXIS_BITS-1:0] gather;
  code_mag_t [ROWS-1:0][1:0][AXIS_BITS-1:0] gather_q;
  bprior_t [ROWS-1:0][1:0][AXIS_BITS-1:0] product;
  bprior_t [ROWS-1:0][1:0][AXIS_BITS-1:0] low_q;

  // label bits per axis
  function automatic logic [2:0] axis_bits(input mod_e modulation);
    case (modulation)
      MOD_QPSK:    axis_bits = 3'd1;
      MOD_QAM16:   axis_bits = 3'd2;
      MOD_QAM64:   axis_bits = 3'd3;
      MOD_QAM1024: axis_bits = 3'd5;
      default:     axis_bits = 3'd4;
    endcase
  endfunction

  // gather one half of the detection indices, the first half in phase 0
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      logic [LAYERS_WIDTH-1:0] index;
      logic [PERM_WIDTH-1:0] layer;
      mod_e modulation;
      logic [2:0] bits;
      logic [LAYER_SLOTS-1:0][LLR_W-1:0] layer_code;
      logic [LLR_W-1:0] code;

      if (rot_map_phase) begin
        index = LAYERS_WIDTH'(row + ROWS);
        layer = rot_map_perm[row+ROWS];
        modulation = rot_map_modulation[row+ROWS];
      end else begin
        index = LAYERS_WIDTH'(row);
        layer = rot_map_perm[row];
        modulation = rot_map_modulation[row];
      end
      bits = axis_bits(modulation);

      layer_code = '0;
      for (int source = 0; source < LAYERS_MAX; source++) begin
        if (layer == PERM_WIDTH'(source)) begin
          layer_code = rot_map_code[source*LAYER_SLOTS+:LAYER_SLOTS];
        end
      end

      for (int axis = 0; axis < 2; axis++) begin
        for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
          // interleaved order puts bit n of I at 2n and of Q at 2n+1, the split order I first
          code = '0;
          if (!rot_map_bit_order) begin
            code = layer_code[2*bit_index+axis];
          end else if (axis == 0) begin
            code = layer_code[bit_index];
          end else begin
            for (int count = 1; count <= AXIS_BITS; count++) begin
              if (bit_index < count && bits == 3'(count)) begin
                code = layer_code[count+bit_index];
              end
            end
          end
          if (index >= rot_map_layers || 3'(bit_index) >= bits) begin
            code = '0;
          end
          gather[row][axis][bit_index].neg = code[LLR_W-1];
          gather[row][axis][bit_index].mag = code[LLR_W-1] ? MAG_W'(-code) : MAG_W'(code);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      phase_q <= 1'b0;
    end else begin
      valid_q <= rot_map_valid;
      phase_q <= rot_map_phase;
    end
  end

  // weight taken with the first phase
  always_ff @(posedge clk) begin
    if (rot_map_valid) begin
      gather_q <= gather;
    end
    if (rot_map_valid && !rot_map_phase) begin
      wm_q <= rot_map_wm;
    end
  end

  // penalties rnd(|L| * Wm, 5)
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      for (int axis = 0; axis < 2; axis++) begin
        for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
          logic [PROD_W:0] scaled;
          scaled = (PROD_W + 1)'(gather_q[row][axis][bit_index].mag) * (PROD_W + 1)'(wm_q) +
              (PROD_W + 1)'(1 << (ROUND_BITS - 1));
          product[row][axis][bit_index].neg = gather_q[row][axis][bit_index].neg;
          product[row][axis][bit_index].pen = PEN_W'(scaled >> ROUND_BITS);
        end
      end
    end
  end

  // the first half waits for the second
  always_ff @(posedge clk) begin
    if (valid_q && !phase_q) begin
      low_q <= product;
    end
  end

  assign map_rot_valid = valid_q && phase_q;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      map_rot_prior[row] = low_q[row];
      map_rot_prior[row+ROWS] = product[row];
    end
  end

endmodule
