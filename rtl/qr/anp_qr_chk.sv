module anp_qr_chk
  import anp_pkg::*;
  import anp_qr_pkg::*;
#(
    parameter  bit          QAM1024     = QAM1024_DEF,
    parameter  bit          PRIOR_INPUT = PRIOR_INPUT_DEF,
    parameter  int unsigned LAYERS_MAX  = LAYERS_MAX_DEF,
    localparam int unsigned BEAT_PORT_W = $clog2(NUM_ANT * NUM_LAYERS_MAX)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ingest_qr_valid,
    input logic                         qr_ingest_ready,
    input cplx16_t                      ingest_qr_data,
    input logic       [BEAT_PORT_W-1:0] ingest_qr_beat,
    input logic       [    NOISE_W-1:0] ingest_qr_noise,
    input mtag_t                        ingest_qr_tag,
    input desc_t      [  NUM_BANKS-1:0] store_qr_desc,
    input logic                         qr_store_valid,
    input logic                         qr_store_bank,
    input logic       [    GROUP_W-1:0] qr_store_group,
    input grp_entry_t                   qr_store_entry,
    input logic                         step_valid      [LAYERS_MAX+1],
    input logic       [      ROW_W-1:0] step_row        [LAYERS_MAX+1],
    input logic                         prior_head_valid
);

  logic chk_rst_n;

  anp_chk_reset u_chk_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .chk_rst_n(chk_rst_n)
  );

  localparam int unsigned GROUP_BEATS = beats_per_group(LAYERS_MAX);
  localparam int unsigned BEAT_W = $clog2(GROUP_BEATS);
  localparam int unsigned LAYER_W = $clog2(LAYERS_MAX);
  localparam int unsigned PERM_BITS = perm_width(LAYERS_MAX);
  localparam logic [BEAT_PORT_W-1:0] LAST_BEAT = BEAT_PORT_W'(GROUP_BEATS - 1);
  localparam int unsigned MAX_LATENCY = (LAYERS_MAX > NUM_LAYERS) ? 700 : 300;
  localparam int unsigned MAX_PENDING = 16;

  localparam int unsigned PTR_W = $clog2(MAX_PENDING);
  localparam int unsigned NS_EXP_MIN = 1;
  localparam int unsigned NS_EXP_MAX = 49;
  localparam logic signed [EXP_W-1:0] EXPONENT_WEAK = EXP_W'(13);
  localparam int unsigned A24_PROD_W = SAMPLE_W + 17;
  localparam int unsigned SIGMA_W = 32;
  localparam logic [NSM_W-1:0] FLOOR_MANT = 16'hfffe;
  localparam int unsigned WM_LOW = 128;
  localparam int unsigned WM_HIGH = 256;

  // group tracking, a ring of outstanding tags with their start cycle
  logic beat_accept;
  logic group_done;
  logic [BEAT_PORT_W-1:0] beat_expected_q;
  logic [NOISE_W-1:0] group_noise_q;
  mtag_t group_tag_q;
  logic [31:0] cycle_q;
  mtag_t pending_tag_q[MAX_PENDING];
  logic [31:0] pending_start_q[MAX_PENDING];
  logic [NOISE_W-1:0] pending_noise_q[MAX_PENDING];
  logic pending_weak_q[MAX_PENDING];
  logic pending_zero_q[MAX_PENDING];
  logic pending_coarse_q[MAX_PENDING];
  logic pending_prior_q[MAX_PENDING];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W:0] count_q;
  logic tag_match;
  logic perm_unique;
  logic [31:0] oldest_age;
  logic oldest_noise_zero;
  logic oldest_prior;
  logic desc_narrow;
  desc_t group_desc_q;
  logic group_weak;
  logic group_zero;
  logic group_coarse;
  logic entry_beyond_zero;

  assign beat_accept = ingest_qr_valid && qr_ingest_ready;
  assign group_done  = beat_accept && (ingest_qr_beat == LAST_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_expected_q <= '0;
    end else if (beat_accept) begin
      beat_expected_q <= (ingest_qr_beat == LAST_BEAT) ? '0 : ingest_qr_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && (ingest_qr_beat == '0)) begin
      group_noise_q <= ingest_qr_noise;
      group_tag_q   <= ingest_qr_tag;
      group_desc_q  <= store_qr_desc[ingest_qr_tag.bank];
    end
  end

  // a24 of the group from the inputs, as the exponent rule reads it
  function automatic logic [SIGMA_W-1:0] isqrt(input logic [2*SIGMA_W-1:0] value);
    logic [SIGMA_W-1:0] root;
    logic [SIGMA_W-1:0] trial;
    root = '0;
    for (int bit_index = SIGMA_W - 1; bit_index >= 0; bit_index--) begin
      trial = root | (SIGMA_W'(1) << bit_index);
      if ((2 * SIGMA_W)'(trial) * (2 * SIGMA_W)'(trial) <= value) begin
        root = trial;
      end
    end
    return root;
  endfunction

  desc_t beat_desc;
  logic [LAYER_W-1:0] beat_layer;
  logic [2:0] beat_antenna;
  logic beat_used;
  logic signed [A24_PROD_W-1:0] beat_a24_re;
  logic signed [A24_PROD_W-1:0] beat_a24_im;
  logic beat_a24_nonzero;
  logic beat_t_nonzero;
  logic antenna_a24_nonzero;
  logic antenna_t_nonzero;
  logic antenna_a24_q;
  logic antenna_t_q;
  logic noise_a24_nonzero;
  logic noise_t_nonzero;

  assign beat_desc = (ingest_qr_beat == '0) ? store_qr_desc[ingest_qr_tag.bank] : group_desc_q;
  assign beat_layer = ingest_qr_beat[BEAT_W-1:3];
  assign beat_antenna = ingest_qr_beat[2:0];
  assign beat_used = (LAYERS_W'(beat_layer) < beat_desc.cfg.layers)
      && (ANT_W'(beat_antenna) < beat_desc.cfg.antennas);
  assign beat_a24_re = ($signed(
      ingest_qr_data.re
  ) * $signed(
      {1'b0, norm_const(beat_desc.cfg.modulation[beat_layer])}
  ) + A24_PROD_W'(128)) >>> 8;
  assign beat_a24_im = ($signed(
      ingest_qr_data.im
  ) * $signed(
      {1'b0, norm_const(beat_desc.cfg.modulation[beat_layer])}
  ) + A24_PROD_W'(128)) >>> 8;
  assign beat_a24_nonzero = beat_used && ((beat_a24_re != '0) || (beat_a24_im != '0));
  assign beat_t_nonzero = beat_used && (((beat_a24_re >>> 8) != '0) || ((beat_a24_im >>> 8) != '0));
  assign antenna_a24_nonzero = ((ingest_qr_beat == '0) ? 1'b0 : antenna_a24_q) || beat_a24_nonzero;
  assign antenna_t_nonzero = ((ingest_qr_beat == '0) ? 1'b0 : antenna_t_q) || beat_t_nonzero;

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      antenna_a24_q <= antenna_a24_nonzero;
      antenna_t_q   <= antenna_t_nonzero;
    end
  end

  // noise rows, sigma = ISQRT(noise * 2^(26 - NE))
  always_comb begin
    logic [NEXP_W-1:0] noise_exp;
    logic [SIGMA_W-1:0] sigma;
    logic [2*SIGMA_W-1:0] noise_row;
    noise_exp = QAM1024 ? group_desc_q.cfg.noise_exp : '0;
    sigma = isqrt((2 * SIGMA_W)'(group_noise_q) << (26 - noise_exp));
    noise_row = '0;
    noise_a24_nonzero = 1'b0;
    noise_t_nonzero = 1'b0;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      if (LAYERS_W'(layer) < group_desc_q.cfg.layers) begin
        noise_row = ((2 * SIGMA_W)'(sigma) * norm_const(group_desc_q.cfg.modulation[layer]) +
                     (2 * SIGMA_W)'(1 << 15)) >> 16;
        noise_a24_nonzero = noise_a24_nonzero || (noise_row != '0);
        noise_t_nonzero = noise_t_nonzero || ((noise_row >> 8) != '0);
      end
    end
  end

  assign group_zero = !antenna_a24_nonzero && !noise_a24_nonzero;
  assign group_weak = !group_zero && !antenna_t_nonzero && !noise_t_nonzero;
  assign group_coarse = (LAYERS_MAX > NUM_LAYERS)
      && (group_desc_q.cfg.layers > LAYERS_W'(NUM_LAYERS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (group_done) begin
        pending_tag_q[tail_q] <= group_tag_q;
        pending_start_q[tail_q] <= cycle_q;
        pending_noise_q[tail_q] <= group_noise_q;
        pending_weak_q[tail_q] <= group_weak;
        pending_zero_q[tail_q] <= group_zero;
        pending_coarse_q[tail_q] <= group_coarse;
        pending_prior_q[tail_q] <= PRIOR_INPUT && group_desc_q.cfg.prior_en;
        tail_q <= (tail_q == PTR_W'(MAX_PENDING - 1)) ? '0 : tail_q + 1'b1;
      end
      if (qr_store_valid && (count_q != '0)) begin
        head_q <= (head_q == PTR_W'(MAX_PENDING - 1)) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + (PTR_W + 1)'(group_done)
          - (PTR_W + 1)'(qr_store_valid && (count_q != '0));
    end
  end

  assign tag_match = (count_q != '0) && (pending_tag_q[head_q] == {qr_store_bank, qr_store_group});
  assign oldest_age = (count_q != '0) ? cycle_q - pending_start_q[head_q] : '0;
  assign oldest_noise_zero = (pending_noise_q[head_q] == '0);
  assign oldest_prior = pending_prior_q[head_q];

  // without 1024-QAM a committed job has no noise exponent and no code above 256-QAM
  always_comb begin
    desc_t desc;
    desc = store_qr_desc[ingest_qr_tag.bank];
    desc_narrow = (desc.cfg.noise_exp == '0);
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      if ((LAYERS_W'(layer) < desc.cfg.layers) && (desc.cfg.modulation[layer] > MOD_QAM256)) begin
        desc_narrow = 1'b0;
      end
    end
  end

  always_comb begin
    perm_unique = 1'b1;
    for (int first = 0; first < LAYERS_MAX; first++) begin
      for (int second = first + 1; second < LAYERS_MAX; second++) begin
        if (qr_store_entry.perm[first] == qr_store_entry.perm[second]) begin
          perm_unique = 1'b0;
        end
      end
    end
  end

  // steps, off-diagonals and perm bits past the build's size stay zero
  always_comb begin
    entry_beyond_zero = 1'b1;
    for (int step = 0; step < NUM_LAYERS_MAX; step++) begin
      if (step >= LAYERS_MAX) begin
        if (qr_store_entry.qh[step] != '0 || qr_store_entry.r_diag[step] != '0
            || qr_store_entry.perm[step] != '0 || qr_store_entry.beta[step] != '0
            || qr_store_entry.rho[step] != '0) begin
          entry_beyond_zero = 1'b0;
        end
      end else if (int'(qr_store_entry.perm[step]) >= (1 << PERM_BITS)) begin
        entry_beyond_zero = 1'b0;
      end
    end
    for (int pair = offdiag_count(LAYERS_MAX); pair < NUM_OFFDIAG_MAX; pair++) begin
      if (qr_store_entry.r_off[pair] != '0) begin
        entry_beyond_zero = 1'b0;
      end
    end
  end

  // upstream handshake
  a_in_stable :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      ingest_qr_valid && !qr_ingest_ready |=> ingest_qr_valid
      && $stable(
      ingest_qr_data
  ) && $stable(
      ingest_qr_beat
  ) && $stable(
      ingest_qr_tag
  ));

  a_beat_order :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      beat_accept |-> ingest_qr_beat == beat_expected_q);

  a_group_constant :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      beat_accept && (ingest_qr_beat != '0) |->
      ingest_qr_noise == group_noise_q && ingest_qr_tag == group_tag_q);

  // layers and antennas of the tag's bank, as the commit checks them
  a_desc_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      beat_accept && (ingest_qr_beat == '0) |->
      store_qr_desc[ingest_qr_tag.bank].cfg.layers inside {[1 : LAYERS_MAX]}
      && store_qr_desc[ingest_qr_tag.bank].cfg.antennas inside {[1 : NUM_ANT]});

  // the unit never stalls the ingest, so a group can follow every group of beats
  a_ready_held :
  assert property (@(posedge clk) disable iff (!chk_rst_n) qr_ingest_ready);

  a_reset_idle :
  assert property (@(posedge clk) !chk_rst_n |-> !qr_ingest_ready && !qr_store_valid);

  // entries
  a_entry_spacing :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid |=> !qr_store_valid [* GROUP_BEATS - 1]);

  a_entry_once :
  assert property (@(posedge clk) disable iff (!chk_rst_n) qr_store_valid |-> tag_match);

  a_entry_timely :
  assert property (@(posedge clk) disable iff (!chk_rst_n) oldest_age < MAX_LATENCY);

  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!chk_rst_n) count_q < (PTR_W + 1)'(MAX_PENDING));

  for (genvar step = 0; step < LAYERS_MAX; step++) begin : g_diag
    a_diag_positive :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        qr_store_valid |-> qr_store_entry.r_diag[step][R_W-1] == 1'b0);
  end

  a_entry_beyond_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n) qr_store_valid |-> entry_beyond_zero);

  // noise scale and ped unit
  a_noise_zero_scale :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && oldest_noise_zero && !oldest_prior |->
      qr_store_entry.ns_mant == '1 && qr_store_entry.ns_exp == '0
      && qr_store_entry.ped_unit == '0);

  a_noise_scale_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && !oldest_noise_zero && !oldest_prior |->
      qr_store_entry.ns_exp inside {[NSE_W'(NS_EXP_MIN - int'(pending_coarse_q[head_q]))
      : NSE_W'(NS_EXP_MAX - int'(pending_coarse_q[head_q]))]});

  if (!QAM1024) begin : g_default_build
    a_desc_narrow :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        beat_accept && (ingest_qr_beat == '0) |-> desc_narrow);

    a_ped_unit_zero :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        qr_store_valid && !(tag_match && oldest_prior) |-> qr_store_entry.ped_unit == '0);
  end

  // prior weight and signed ped unit
  a_ped_unit_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid |-> qr_store_entry.ped_down <= PD_W'(PED_DOWN_MAX)
      && (qr_store_entry.ped_unit == '0 || qr_store_entry.ped_down == '0));

  a_prior_fields_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && !(tag_match && oldest_prior) |->
      qr_store_entry.prior_wm == '0 && qr_store_entry.ped_down == '0);

  // prior fields ready at the entry write
  if (PRIOR_INPUT) begin : g_prior_fifo
    a_prior_fields_ready :
    assert property (@(posedge clk) disable iff (!chk_rst_n)
        step_valid[LAYERS_MAX] && step_row[LAYERS_MAX] == '0 |-> prior_head_valid);
  end

  // the noise floor n' = 1 gives RSQRT(1) = 65535 at s = 16
  a_prior_noise_floor :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && oldest_prior && oldest_noise_zero |->
      qr_store_entry.ns_mant == FLOOR_MANT);

  // a ped unit off both clamps puts one prior code at 4 to 8 ped lsb
  a_prior_weight_range :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && oldest_prior
      && qr_store_entry.ped_down != PD_W'(PED_DOWN_MAX)
      && qr_store_entry.ped_unit != PU_W'(PED_UNIT_MAX) |->
      qr_store_entry.prior_wm inside {[WM_W'(WM_LOW) : WM_W'(WM_HIGH)]});

  // exponent of a weak matrix and of a matrix zero in a24
  a_exponent_weak :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && pending_weak_q[head_q] |->
      qr_store_entry.exponent == EXPONENT_WEAK);

  a_exponent_zero :
  assert property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && pending_zero_q[head_q] |-> qr_store_entry.exponent == '0);

  a_perm_unique :
  assert property (@(posedge clk) disable iff (!chk_rst_n) qr_store_valid |-> perm_unique);

  a_known :
  assert property (@(posedge clk) disable iff (!chk_rst_n) !$isunknown(
      qr_ingest_ready
  ) && !$isunknown(
      qr_store_valid
  ) && !$isunknown(
      qr_store_bank
  ) && !$isunknown(
      qr_store_group
  ) && !$isunknown(
      qr_store_entry
  ));

  c_weak_group :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && pending_weak_q[head_q]);

  // handoff before the next group's last beat
  // terms taken with a group's last beat are held in one register until the handoff
  logic handoff;
  logic [7:0] ended_q;
  logic [7:0] handed_q;

  assign handoff = step_valid[0] && (step_row[0] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q  <= '0;
      handed_q <= '0;
    end else begin
      ended_q  <= ended_q + 8'(group_done);
      handed_q <= handed_q + 8'(handoff);
    end
  end

  a_handoff_before_next_end :
  assert property (@(posedge clk) disable iff (!chk_rst_n) group_done |-> ended_q == handed_q);

  a_handoff_of_ended_group :
  assert property (@(posedge clk) disable iff (!chk_rst_n) handoff |-> ended_q != handed_q);

  c_prior_unit_down :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && oldest_prior && qr_store_entry.ped_down != '0);

  c_prior_unit_up :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid && tag_match && oldest_prior && qr_store_entry.ped_unit != '0);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!chk_rst_n)
      qr_store_valid ##(GROUP_BEATS) qr_store_valid);

endmodule
