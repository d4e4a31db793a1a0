module anp_ram_1r1w_tb #(
    parameter int WIDTH       = 20,
    parameter int DEPTH       = 48,
    parameter int CYCLES      = 20000,
    parameter int MACRO_DEPTH = 0,
    parameter int MACRO_WIDTH = 0
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic clk;
  logic write_en;
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic read_en;
  logic [ADDR_WIDTH-1:0] read_addr;
  logic [WIDTH-1:0] read_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit check_valid = 1'b0;
  logic [WIDTH-1:0] check_data;
  int errors = 0;
  int checks = 0;
  int collisions = 0;
  int watchdog = 0;

  anp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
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

  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if ($urandom_range(0, 3) == 0)
      return ADDR_WIDTH'($urandom_range(0, (DEPTH < 8) ? DEPTH - 1 : 7));
    return ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
  endfunction

  // reference model, a read of the word being written gets the old word
  always @(posedge clk) begin
    if (check_valid) begin
      checks++;
      if (read_data !== check_data) begin
        $error("read_data %h, expected %h", read_data, check_data);
        errors++;
      end
    end
    if (read_en === 1'b1) begin
      check_valid = written[read_addr];
      check_data  = model[read_addr];
      if (write_en && write_addr == read_addr) collisions++;
    end
    if (write_en === 1'b1) begin
      model[write_addr]   = write_data;
      written[write_addr] = 1'b1;
    end
  end

  // stimulus on the falling edge
  initial begin
    write_en = 1'b0;
    write_addr = '0;
    write_data = '0;
    read_en = 1'b0;
    read_addr = '0;
    repeat (2) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      write_en = ($urandom_range(0, 99) < ((cycle < CYCLES / 4) ? 80 : 40));
      write_addr = random_addr();
      write_data = random_word();
      read_en = ($urandom_range(0, 99) < 60);
      read_addr = random_addr();
    end

    @(negedge clk);
    write_en = 1'b0;
    read_en  = 1'b0;
    @(negedge clk);
    $display("%0d reads checked, %0d same-address collisions", checks, collisions);
    if (checks < CYCLES / 10 || collisions == 0) begin
      $error("weak run: %0d reads checked, %0d collisions", checks, collisions);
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
