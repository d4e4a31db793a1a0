module tb_prior_map #(
    parameter bit QAM1024    = 1'b0,
    parameter int LAYERS_MAX = 4,
    parameter int LLR_W      = 8
);

  import anp_pkg::*;

  localparam int SLOTS = out_bits(QAM1024, LAYERS_MAX);
  localparam int AXIS_BITS = QAM1024 ? AXIS_BITS_MAX : AXIS_BITS_MAX - 1;
  localparam int PERM_WIDTH = perm_width(LAYERS_MAX);
  localparam int LAYERS_WIDTH = $clog2(LAYERS_MAX + 1);
  localparam int PRIOR_W = LAYERS_MAX * 2 * AXIS_BITS * $bits(bprior_t);
  localparam int DRAIN = 32;

  typedef struct {
    int gap;
    logic [LAYERS_WIDTH-1:0] layers;
    logic bit_order;
    logic [WM_W-1:0] wm;
    logic [LAYERS_MAX-1:0][PERM_WIDTH-1:0] perm;
    mod_e [LAYERS_MAX-1:0] modulation;
    logic [SLOTS-1:0][LLR_W-1:0] code;
  } re_t;

  logic clk;
  logic rst_n;
  logic rot_map_valid;
  logic rot_map_phase;
  logic [SLOTS-1:0][LLR_W-1:0] rot_map_code;
  logic [LAYERS_WIDTH-1:0] rot_map_layers;
  logic [LAYERS_MAX-1:0][PERM_WIDTH-1:0] rot_map_perm;
  mod_e [LAYERS_MAX-1:0] rot_map_modulation;
  logic rot_map_bit_order;
  logic [WM_W-1:0] rot_map_wm;
  logic map_rot_valid;
  bprior_t [LAYERS_MAX-1:0][1:0][AXIS_BITS-1:0] map_rot_prior;

  anp_prior_map #(
      .QAM1024   (QAM1024),
      .LAYERS_MAX(LAYERS_MAX),
      .LLR_W     (LLR_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rot_map_valid     (rot_map_valid),
      .rot_map_phase     (rot_map_phase),
      .rot_map_code      (rot_map_code),
      .rot_map_layers    (rot_map_layers),
      .rot_map_perm      (rot_map_perm),
      .rot_map_modulation(rot_map_modulation),
      .rot_map_bit_order (rot_map_bit_order),
      .rot_map_wm        (rot_map_wm),
      .map_rot_valid     (map_rot_valid),
      .map_rot_prior     (map_rot_prior)
  );

  re_t stimulus[$];
  logic [PRIOR_W-1:0] expected[$];
  int issue_cycle[$];
  string test_dir;
  int errors;
  int compared;
  int cycle;
  int latency_min;
  int latency_max;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic read_files();
    int file;
    int count;
    int gap;
    int layers;
    int bit_order;
    int wm;
    logic [LAYERS_MAX*PERM_WIDTH-1:0] perm;
    logic [LAYERS_MAX*MOD_CODE_W-1:0] modulation;
    logic [SLOTS*LLR_W-1:0] code;
    logic [PRIOR_W-1:0] prior;

    file = $fopen({test_dir, "/counts.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "no %s/counts.txt", test_dir);
    end
    if ($fscanf(file, "%d", count) != 1) begin
      $fatal(1, "short %s/counts.txt", test_dir);
    end
    $fclose(file);

    file = $fopen({test_dir, "/stim.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "no %s/stim.txt", test_dir);
    end
    for (int index = 0; index < count; index++) begin
      if ($fscanf(file, "%d %d %d %d %h %h %h", gap, layers, bit_order, wm, perm, modulation, code)
          != 7) begin
        $fatal(1, "short %s/stim.txt at line %0d", test_dir, index + 1);
      end
      stimulus.push_back('{gap, LAYERS_WIDTH'(layers), bit_order[0], WM_W'(wm), perm, modulation, code});
    end
    $fclose(file);

    file = $fopen({test_dir, "/expected.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "no %s/expected.txt", test_dir);
    end
    for (int index = 0; index < count; index++) begin
      if ($fscanf(file, "%h", prior) != 1) begin
        $fatal(1, "short %s/expected.txt at line %0d", test_dir, index + 1);
      end
      expected.push_back(prior);
    end
    $fclose(file);
  endtask

  // idle cycles carry random inputs, which the mapper must ignore
  task automatic drive_idle();
    rot_map_valid = 1'b0;
    rot_map_phase = 1'b0;
    rot_map_layers = LAYERS_WIDTH'($urandom);
    rot_map_bit_order = 1'($urandom);
    rot_map_wm = WM_W'($urandom);
    for (int j = 0; j < LAYERS_MAX; j++) begin
      rot_map_perm[j] = PERM_WIDTH'($urandom);
      rot_map_modulation[j] = mod_e'($urandom_range(0, QAM1024 ? 4 : 3));
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      rot_map_code[slot] = LLR_W'($urandom);
    end
  endtask

  // both phases of an RE see the same inputs, as in the rotation unit
  task automatic drive_re(input re_t re);
    rot_map_valid = 1'b1;
    rot_map_layers = re.layers;
    rot_map_bit_order = re.bit_order;
    rot_map_wm = re.wm;
    rot_map_perm = re.perm;
    rot_map_modulation = re.modulation;
    rot_map_code = re.code;
    rot_map_phase = 1'b0;
    issue_cycle.push_back(cycle);
    @(negedge clk);
    rot_map_phase = 1'b1;
    @(negedge clk);
  endtask

  // output check
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(map_rot_valid)) begin
        $error("cycle %0d map_rot_valid unknown", cycle);
        errors++;
      end else if (map_rot_valid) begin
        if (expected.size() == 0 || issue_cycle.size() == 0) begin
          $error("cycle %0d unexpected output", cycle);
          errors++;
        end else begin
          logic [PRIOR_W-1:0] want;
          int latency;

          want = expected.pop_front();
          latency = cycle - issue_cycle.pop_front();
          latency_min = (compared == 0 || latency < latency_min) ? latency : latency_min;
          latency_max = (compared == 0 || latency > latency_max) ? latency : latency_max;
          if (map_rot_prior !== want) begin
            $error("cycle %0d RE %0d priors differ\n  %h\n  expected %h", cycle, compared,
                   map_rot_prior, want);
            for (int j = 0; j < LAYERS_MAX; j++) begin
              for (int axis = 0; axis < 2; axis++) begin
                for (int n = 0; n < AXIS_BITS; n++) begin
                  bprior_t got_bit;
                  bprior_t want_bit;

                  got_bit = map_rot_prior[j][axis][n];
                  want_bit = want[((j*2+axis)*AXIS_BITS+n)*$bits(bprior_t)+:$bits(bprior_t)];
                  if (got_bit !== want_bit) begin
                    $display("  index %0d axis %0d bit %0d: neg %b pen %0d, expected neg %b pen %0d",
                             j, axis, n, got_bit.neg, got_bit.pen, want_bit.neg, want_bit.pen);
                  end
                end
              end
            end
            errors++;
          end
          compared++;
        end
      end
    end
  end

  initial begin
    int total;
    int wait_cycles;

    errors = 0;
    compared = 0;
    cycle = 0;
    latency_min = 0;
    latency_max = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      test_dir = ".";
    end
    read_files();
    total = expected.size();
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    foreach (stimulus[index]) begin
      repeat (stimulus[index].gap) begin
        drive_idle();
        @(negedge clk);
      end
      drive_re(stimulus[index]);
    end
    drive_idle();

    wait_cycles = 0;
    while (compared < total && wait_cycles < DRAIN) begin
      @(negedge clk);
      drive_idle();
      wait_cycles++;
    end
    repeat (DRAIN) begin
      @(negedge clk);
      drive_idle();
    end

    if (compared != total) begin
      $error("%0d of %0d REs came out", compared, total);
      errors++;
    end
    if (total == 0) begin
      $error("no REs compared");
      errors++;
    end
    $display("prior map: %0d REs compared, %0d errors, latency %0d to %0d cycles from phase 0",
             compared, errors, latency_min, latency_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
