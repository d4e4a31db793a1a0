module anp_ram_sp_tb #(
    parameter int WIDTH       = 24,
    parameter int DEPTH       = 37,
    parameter int CYCLES      = 20000,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic clk;
  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit check_valid = 1'b0;
  logic [WIDTH-1:0] check_data;
  int errors = 0;
  int checks = 0;
  int watchdog = 0;

  anp_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // macro shape picked by the wrapper, unchecked at MACRO_DEPTH 0
  if (MACRO_DEPTH > 0) begin : g_macro_check
    initial begin
      if (u_dut.g_macros.MACRO_DEPTH != MACRO_DEPTH || u_dut.g_macros.MACRO_WIDTH != MACRO_WIDTH) begin
        $error("macro %0dx%0d, expected %0dx%0d", u_dut.g_macros.MACRO_DEPTH,
               u_dut.g_macros.MACRO_WIDTH, MACRO_DEPTH, MACRO_WIDTH);
        errors++;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // reference model, read before write
  always @(posedge clk) begin
    if (check_valid) begin
      checks++;
      if (rdata !== check_data) begin
        $error("rdata %h, expected %h", rdata, check_data);
        errors++;
      end
    end
    if (en === 1'b1) begin
      check_valid = written[addr];
      check_data  = model[addr];
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end
  end

  // stimulus on the falling edge
  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en = ($urandom_range(0, 99) < 70);
      we = ($urandom_range(0, 99) < ((cycle < CYCLES / 4) ? 80 : 40));
      // a narrow window now and then, to read back recent writes
      if ($urandom_range(0, 3) == 0) begin
        addr = ADDR_WIDTH'($urandom_range(0, (DEPTH < 8) ? DEPTH - 1 : 7));
      end else begin
        addr = ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      end
      wdata = random_word();
    end

    @(negedge clk);
    en = 1'b0;
    @(negedge clk);
    $display("%0d reads checked", checks);
    if (checks < CYCLES / 10) begin
      $error("weak run: %0d reads checked", checks);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > CYCLES + 100) $fatal(1, "watchdog expired");
  end

endmodule
