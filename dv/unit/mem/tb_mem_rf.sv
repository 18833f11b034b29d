// =============================================================================
// tb_mem_rf.sv : random traffic check of one mc_rf_1r1w shape
// =============================================================================

module tb_mem_rf #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 64,
    parameter bit          HOLD_WRITE = 1'b0,
    parameter bit          MACRO      = 1'b0,
    parameter int unsigned CYCLES     = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output logic done,
    output int   errors,
    output int   collisions,
    output int   follows,
    output int   checks
);

  localparam int unsigned AddrW = $clog2(DEPTH);

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  mc_rf_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .HOLD_WRITE(HOLD_WRITE),
      .MACRO     (MACRO)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [WIDTH-1:0] model       [DEPTH];
  bit               written     [DEPTH];
  bit               prev_re;
  bit               prev_known;
  logic [WIDTH-1:0] prev_expect;
  bit               last_known;
  logic [WIDTH-1:0] last_value;
  bit               prev_we;
  logic [AddrW-1:0] prev_waddr;
  int               count;
  logic [AddrW-1:0] base;

  // Filled in whole 32-bit draws, then cut to the width
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int k = 0; k < int'(WIDTH); k += 32) word[k+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Most addresses fall near a moving base so that reads meet writes
  function automatic logic [AddrW-1:0] random_addr();
    int unsigned addr;
    if ($urandom_range(0, 3) != 0) addr = (int'(base) + $urandom_range(0, 3)) % DEPTH;
    else addr = $urandom_range(0, DEPTH - 1);
    return AddrW'(addr);
  endfunction

  initial begin
    done       = 1'b0;
    errors     = 0;
    collisions = 0;
    follows    = 0;
    checks     = 0;
    count      = 0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;
    base       = '0;
    prev_re    = 1'b0;
    prev_we    = 1'b0;
    last_known = 1'b0;
    for (int a = 0; a < int'(DEPTH); a++) written[a] = 1'b0;
  end

  always @(posedge clk) begin
    if (run && !done) begin

      // Result of the read presented at the previous edge, or the held word
      if (prev_re) begin
        if (prev_known) begin
          checks++;
          if (rdata !== prev_expect) begin
            errors++;
            $display("ERROR rf %0dx%0d hold %0d: read %h, expected %h", DEPTH, WIDTH, HOLD_WRITE,
                     rdata, prev_expect);
          end
        end
        last_known = prev_known;
        last_value = prev_expect;
      end else if (last_known && rdata !== last_value) begin
        errors++;
        $display("ERROR rf %0dx%0d hold %0d: read data did not hold", DEPTH, WIDTH, HOLD_WRITE);
      end

      // This edge: the read sees the words written before it
      prev_re     = re;
      prev_known  = re && written[raddr];
      prev_expect = model[raddr];
      if (re && we && raddr == waddr && written[raddr]) collisions++;
      if (re && prev_we && raddr == prev_waddr && written[raddr]) follows++;
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
      prev_we    = we;
      prev_waddr = waddr;

      // Next stimulus
      if ($urandom_range(0, 63) == 0) base <= AddrW'($urandom_range(0, DEPTH - 1));
      we    <= $urandom_range(0, 99) < 60;
      re    <= $urandom_range(0, 99) < 60;
      waddr <= random_addr();
      raddr <= random_addr();
      wdata <= random_word();

      count++;
      if (count == int'(CYCLES)) done <= 1'b1;
    end
  end

endmodule
