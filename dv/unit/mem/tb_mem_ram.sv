// =============================================================================
// tb_mem_ram.sv : random traffic check of one mc_ram_sp shape
// =============================================================================

module tb_mem_ram #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 256,
    parameter bit          MACRO  = 1'b0,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    input  logic run,
    output logic done,
    output int   errors,
    output int   follows,
    output int   checks
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic             ce;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  mc_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [WIDTH-1:0] model       [DEPTH];
  bit               written     [DEPTH];
  bit               prev_known;
  logic [WIDTH-1:0] prev_expect;
  bit               prev_write;
  logic [AddrW-1:0] prev_addr;
  int               count;
  logic [AddrW-1:0] base;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int k = 0; k < int'(WIDTH); k += 32) word[k+:32] = $urandom;
    return word;
  endfunction

  function automatic logic [AddrW-1:0] random_addr();
    int unsigned pick;
    if ($urandom_range(0, 3) != 0) pick = (int'(base) + $urandom_range(0, 3)) % DEPTH;
    else pick = $urandom_range(0, DEPTH - 1);
    return AddrW'(pick);
  endfunction

  initial begin
    done       = 1'b0;
    errors     = 0;
    follows    = 0;
    checks     = 0;
    count      = 0;
    ce         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    base       = '0;
    prev_known = 1'b0;
    prev_write = 1'b0;
    for (int a = 0; a < int'(DEPTH); a++) written[a] = 1'b0;
  end

  always @(posedge clk) begin
    if (run && !done) begin

      // Read data is defined only in the cycle after a read
      if (prev_known) begin
        checks++;
        if (rdata !== prev_expect) begin
          errors++;
          $display("ERROR ram %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, prev_expect);
        end
      end

      prev_known  = ce && !we && written[addr];
      prev_expect = model[addr];
      if (ce && !we && prev_write && addr == prev_addr) follows++;
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      prev_write = ce && we;
      prev_addr  = addr;

      // Next stimulus
      if ($urandom_range(0, 63) == 0) base <= AddrW'($urandom_range(0, DEPTH - 1));
      ce    <= $urandom_range(0, 99) < 80;
      we    <= $urandom_range(0, 99) < 50;
      addr  <= random_addr();
      wdata <= random_word();

      count++;
      if (count == int'(CYCLES)) done <= 1'b1;
    end
  end

endmodule
