// =============================================================================
// mc_txbuf_rf.sv : staging register file with a held write
// =============================================================================

module mc_txbuf_rf #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // The write enable comes late from the cell allocator. It is registered
  // here and applied one cycle later, so that it ends at one flop instead of
  // the enables of every entry. A read of the held entry takes the held word,
  // and a read of the entry written in the same cycle still returns the old
  // word, as in mc_rf_1r1w.

  logic             held_we;
  logic [AddrW-1:0] held_addr;
  logic [WIDTH-1:0] held_data;
  logic             forward_q;
  logic [WIDTH-1:0] forward_data_q;
  logic [WIDTH-1:0] file_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_we   <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      held_we <= we;
      if (re) forward_q <= held_we && held_addr == raddr;
    end
  end

  always_ff @(posedge clk) begin
    if (we) begin
      held_addr <= waddr;
      held_data <= wdata;
    end
    if (re) forward_data_q <= held_data;
  end

  mc_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_file (
      .clk  (clk),
      .we   (held_we),
      .waddr(held_addr),
      .wdata(held_data),
      .re   (re),
      .raddr(raddr),
      .rdata(file_rdata)
  );

  assign rdata = forward_q ? forward_data_q : file_rdata;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_held_known :
  assert property (@(posedge clk) disable iff (!rst_n) held_we |-> !$isunknown(held_addr));

endmodule
