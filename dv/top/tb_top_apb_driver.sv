module tb_top_apb_driver #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter int WAIT_LIMIT = 64
) (
    input  logic                clk,
    output logic [  ADDR_W-1:0] paddr,
    output logic                psel,
    output logic                penable,
    output logic                pwrite,
    output logic [  DATA_W-1:0] pwdata,
    output logic [DATA_W/8-1:0] pstrb,
    input  logic [  DATA_W-1:0] prdata,
    input  logic                pready,
    input  logic                pslverr
);

  int unsigned wait_cycles;
  int unsigned transfers = 0;
  time changed_at;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
  end

  // call at a falling edge, the block sees the setup phase at the next rising edge
  task automatic access (input logic write, input logic [ADDR_W-1:0] addr,
                         input logic [DATA_W-1:0] data, input logic [DATA_W/8-1:0] strb,
                         output logic [DATA_W-1:0] rdata, output logic slverr);
    changed_at = $time;
    paddr = addr;
    pwrite = write;
    pwdata = write ? data : '0;
    pstrb = write ? strb : '0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    changed_at = $time;
    penable = 1'b1;
    wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      wait_cycles++;
      if (wait_cycles > WAIT_LIMIT) begin
        $fatal(1, "apb %0s at 0x%03h: no pready after %0d cycles", write ? "write" : "read", addr,
               WAIT_LIMIT);
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    transfers++;
    @(negedge clk);
    changed_at = $time;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = '0;
  endtask

  // the parts of an access that a reset cuts, each called at a falling edge
  function automatic void setup(input logic write, input logic [ADDR_W-1:0] addr,
                                input logic [DATA_W-1:0] data, input logic [DATA_W/8-1:0] strb);
    changed_at = $time;
    paddr = addr;
    pwrite = write;
    pwdata = write ? data : '0;
    pstrb = write ? strb : '0;
    psel = 1'b1;
    penable = 1'b0;
  endfunction

  function automatic void enable();
    changed_at = $time;
    penable = 1'b1;
  endfunction

  function automatic void idle();
    changed_at = $time;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = '0;
  endfunction

endmodule
