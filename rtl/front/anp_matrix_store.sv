module anp_matrix_store
  import anp_pkg::*;
#(
    parameter int GROUPS_PER_BANK = GROUPS_PER_BANK_DEF,
    parameter bit QAM1024 = QAM1024_DEF,
    parameter bit PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter int LAYERS_MAX = LAYERS_MAX_DEF
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      ingest_store_start,
    input  logic                                      ingest_store_start_bank,
    input  desc_t                                     ingest_store_desc,
    input  logic                                      ingest_store_close,
    input  logic                                      ingest_store_close_bank,
    input  logic        [ GCOUNT_W-1:0]               ingest_store_groups,
    input  logic                                      qr_store_valid,
    input  logic                                      qr_store_bank,
    input  logic        [  GROUP_W-1:0]               qr_store_group,
    input  grp_entry_t                                qr_store_entry,
    input  logic                                      rot_store_start,
    input  logic                                      rot_store_start_bank,
    input  logic                                      rot_store_free,
    input  logic                                      rot_store_free_bank,
    input  logic                                      rot_store_rd_valid,
    input  logic                                      rot_store_rd_bank,
    input  logic        [  GROUP_W-1:0]               rot_store_rd_group,
    output grp_entry_t                                store_rot_rd_entry,
    output bank_state_e [NUM_BANKS-1:0]               store_bank_state,
    output desc_t       [NUM_BANKS-1:0]               store_bank_desc,
    output logic        [NUM_BANKS-1:0][GCOUNT_W-1:0] store_bank_count
);

  localparam int ADDR_W = (GROUPS_PER_BANK > 1) ? $clog2(GROUPS_PER_BANK) : 1;
  localparam int ENTRY_W = grp_entry_width(QAM1024, LAYERS_MAX, PRIOR_INPUT);
  localparam int OFFDIAG = offdiag_count(LAYERS_MAX);
  localparam int PERM_WIDTH = perm_width(LAYERS_MAX);

  if (LAYERS_MAX != 4 && LAYERS_MAX != 8) begin : g_build_check
    $error("LAYERS_MAX must be 4 or 8");
  end

  // fields of a build in their grp_entry_t order, ped_unit appended with 1024-QAM or priors and
  // the prior fields below it
  typedef struct packed {
    cplx16_t [LAYERS_MAX-1:0][NUM_ANT-1:0] qh;
    logic [LAYERS_MAX-1:0][R_W-1:0] r_diag;
    cplx16_t [OFFDIAG-1:0] r_off;
    logic [LAYERS_MAX-1:0][PERM_WIDTH-1:0] perm;
    logic [LAYERS_MAX-1:0][BETA_W-1:0] beta;
    logic [LAYERS_MAX-1:0][RHO_W-1:0] rho;
    logic [NSM_W-1:0] ns_mant;
    logic [NSE_W-1:0] ns_exp;
    logic signed [EXP_W-1:0] exponent;
  } stored_entry_t;

  localparam int STORED_W = $bits(stored_entry_t);

  stored_entry_t stored_wdata;
  stored_entry_t stored_rdata;
  logic [ENTRY_W-1:0] entry_wdata;
  logic [ENTRY_W-1:0] bank_rdata[NUM_BANKS];
  logic read_valid_q;
  logic read_bank_q;
  logic [ENTRY_W-1:0] read_entry_q;

  // descriptor fields the build keeps
  function automatic desc_t build_desc(input desc_t desc);
    desc_t result;
    result = desc;
    if (!QAM1024) begin
      for (int layer = 0; layer < NUM_LAYERS_MAX; layer++) begin
        result.cfg.modulation[layer] = mod_e'({1'b0, desc.cfg.modulation[layer][MOD_W-1:0]});
      end
      result.cfg.noise_exp = '0;
    end
    if (!PRIOR_INPUT) begin
      result.cfg.prior_en = 1'b0;
      result.cfg.prior_rm = '0;
      result.cfg.prior_rf = '0;
    end
    if (LAYERS_MAX <= NUM_LAYERS) begin
      result.cfg.layers[LAYERS_W-1] = 1'b0;
      for (int layer = NUM_LAYERS; layer < NUM_LAYERS_MAX; layer++) begin
        result.cfg.modulation[layer] = MOD_QPSK;
      end
    end
    return result;
  endfunction

  // entry packing
  always_comb begin
    for (int step = 0; step < LAYERS_MAX; step++) begin
      stored_wdata.qh[step] = qr_store_entry.qh[step];
      stored_wdata.r_diag[step] = qr_store_entry.r_diag[step];
      stored_wdata.perm[step] = PERM_WIDTH'(qr_store_entry.perm[step]);
      stored_wdata.beta[step] = qr_store_entry.beta[step];
      stored_wdata.rho[step] = qr_store_entry.rho[step];
    end
    for (int index = 0; index < OFFDIAG; index++) begin
      stored_wdata.r_off[index] = qr_store_entry.r_off[index];
    end
    stored_wdata.ns_mant  = qr_store_entry.ns_mant;
    stored_wdata.ns_exp   = qr_store_entry.ns_exp;
    stored_wdata.exponent = qr_store_entry.exponent;
  end

  if (PRIOR_INPUT) begin : g_prior
    assign entry_wdata = {
      stored_wdata, qr_store_entry.ped_unit, qr_store_entry.ped_down, qr_store_entry.prior_wm
    };
  end else if (QAM1024) begin : g_ped_unit
    assign entry_wdata = {stored_wdata, qr_store_entry.ped_unit};
  end else begin : g_no_ped_unit
    assign entry_wdata = stored_wdata;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    bank_state_e state_q;
    bank_state_e state_d;
    desc_t desc_q;
    logic [GCOUNT_W-1:0] count_q;
    logic [GCOUNT_W-1:0] groups_q;
    logic closed_q;
    logic start_hit;
    logic close_hit;
    logic write_hit;
    logic read_hit;
    logic rot_start_hit;
    logic free_hit;
    logic fill_start;
    logic fill_write;
    logic fill_close;
    logic count_en;
    logic close_en;
    logic ram_en;
    logic [ADDR_W-1:0] ram_addr;

    assign start_hit = ingest_store_start && (ingest_store_start_bank == bank[0]);
    assign close_hit = ingest_store_close && (ingest_store_close_bank == bank[0]);
    assign write_hit = qr_store_valid && (qr_store_bank == bank[0]);
    assign read_hit = rot_store_rd_valid && (rot_store_rd_bank == bank[0]);
    assign rot_start_hit = rot_store_start && (rot_store_start_bank == bank[0]);
    assign free_hit = rot_store_free && (rot_store_free_bank == bank[0]);

    assign fill_start = start_hit && (state_q == BANK_FREE);
    assign fill_write = write_hit && (state_q == BANK_FILL);
    assign fill_close = close_hit && (state_q == BANK_FILL);

    // ownership states
    always_comb begin
      state_d = state_q;
      case (state_q)
        BANK_FREE: begin
          if (start_hit) begin
            state_d = BANK_FILL;
          end
        end
        BANK_FILL: begin
          if (closed_q && (count_q == groups_q)) begin
            state_d = BANK_READY;
          end
        end
        BANK_READY: begin
          if (free_hit) begin
            state_d = BANK_FREE;
          end else if (rot_start_hit) begin
            state_d = BANK_READ;
          end
        end
        default: begin
          if (free_hit) begin
            state_d = BANK_FREE;
          end
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= BANK_FREE;
      end else begin
        state_q <= state_d;
      end
    end

    // descriptor
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_q <= '0;
      end else if (fill_start) begin
        desc_q <= ingest_store_desc;
      end
    end

    // written groups and close
    // one enable and a select for each register, because an else-if chain on the exclusive
    // state tests is built as a parallel mux whose unused arm is x in the equivalence reference
    assign count_en = fill_start || fill_write;
    assign close_en = fill_start || fill_close;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (count_en) begin
        count_q <= fill_start ? '0 : count_q + GCOUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed_q <= 1'b0;
        groups_q <= '0;
      end else if (close_en) begin
        closed_q <= !fill_start;
        groups_q <= fill_start ? '0 : ingest_store_groups;
      end
    end

    // entries
    assign ram_en   = write_hit || read_hit;
    assign ram_addr = write_hit ? ADDR_W'(qr_store_group) : ADDR_W'(rot_store_rd_group);

    anp_ram_sp #(
        .WIDTH(ENTRY_W),
        .DEPTH(GROUPS_PER_BANK)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (write_hit),
        .addr (ram_addr),
        .wdata(entry_wdata),
        .rdata(bank_rdata[bank])
    );

    assign store_bank_state[bank] = state_q;
    assign store_bank_desc[bank]  = build_desc(desc_q);
    assign store_bank_count[bank] = count_q;
  end

  // read data follows the bank of the last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else if (rot_store_rd_valid) begin
      read_bank_q <= rot_store_rd_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rot_store_rd_valid;
    end
  end

  // read entry register, held until the next read
  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      read_entry_q <= bank_rdata[read_bank_q];
    end
  end

  // entry unpacking, fields past the build read as zero
  assign stored_rdata = read_entry_q[ENTRY_W-1-:STORED_W];

  always_comb begin
    store_rot_rd_entry = '0;
    for (int step = 0; step < LAYERS_MAX; step++) begin
      store_rot_rd_entry.qh[step] = stored_rdata.qh[step];
      store_rot_rd_entry.r_diag[step] = stored_rdata.r_diag[step];
      store_rot_rd_entry.perm[step] = PERM_W'(stored_rdata.perm[step]);
      store_rot_rd_entry.beta[step] = stored_rdata.beta[step];
      store_rot_rd_entry.rho[step] = stored_rdata.rho[step];
    end
    for (int index = 0; index < OFFDIAG; index++) begin
      store_rot_rd_entry.r_off[index] = stored_rdata.r_off[index];
    end
    store_rot_rd_entry.ns_mant  = stored_rdata.ns_mant;
    store_rot_rd_entry.ns_exp   = stored_rdata.ns_exp;
    store_rot_rd_entry.exponent = stored_rdata.exponent;
    if (PRIOR_INPUT) begin
      store_rot_rd_entry.ped_unit = read_entry_q[PD_W+WM_W+:PU_W];
      store_rot_rd_entry.ped_down = read_entry_q[WM_W+:PD_W];
      store_rot_rd_entry.prior_wm = read_entry_q[WM_W-1:0];
    end else if (QAM1024) begin
      store_rot_rd_entry.ped_unit = read_entry_q[PU_W-1:0];
    end
  end

endmodule
