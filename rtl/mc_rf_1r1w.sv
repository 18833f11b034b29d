// =============================================================================
// mc_rf_1r1w.sv : one-read one-write register file wrapper
// =============================================================================

module mc_rf_1r1w #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // Read data is registered and holds until the next read. A read of the
  // address written in the same cycle returns the old word.

`ifdef MC_FAKERAM
  // Files above the flow's flip-flop array limit
  localparam int unsigned MacroBits = 4096;
  localparam bit UseMacro = DEPTH * WIDTH > MacroBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro

    // =========================================================================
    // ASAP7 fakeregfile tiling
    // =========================================================================

    localparam int unsigned MacroD = (DEPTH >= 128) ? 128 : (DEPTH >= 64) ? 64 : 32;
    localparam int unsigned MacroW = (MacroD == 32) ? 46 : 64;
    localparam int unsigned MacroA = $clog2(MacroD);
    localparam int unsigned Rows = (DEPTH + MacroD - 1) / MacroD;
    localparam int unsigned Cols = (WIDTH + MacroW - 1) / MacroW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    // The macro gives no order between a read and a write of one entry at
    // the same edge. Each write is therefore held one cycle and applied in
    // the next, and a read of that entry takes the held word instead, which
    // also keeps the write of the read cycle out of the result.
    logic                   pend_we_q;
    logic [      AddrW-1:0] pend_addr_q;
    logic [      WIDTH-1:0] pend_data_q;
    logic                   fwd_q;
    logic [      WIDTH-1:0] fwd_data_q;
    logic [       RowW-1:0] rrow;
    logic [       RowW-1:0] wrow;
    logic [       RowW-1:0] rrow_q;
    logic [     MacroA-1:0] rentry;
    logic [     MacroA-1:0] wentry;
    logic [Cols*MacroW-1:0] wide_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*MacroW-1:0] row_rdata   [Rows];
    /* verilator lint_on UNUSEDSIGNAL */

    if (Rows > 1) begin : g_rows_addr
      assign rrow = raddr[AddrW-1:MacroA];
      assign wrow = pend_addr_q[AddrW-1:MacroA];
    end else begin : g_row_addr
      assign rrow = '0;
      assign wrow = '0;
    end

    assign rentry     = MacroA'(raddr);
    assign wentry     = MacroA'(pend_addr_q);
    assign wide_wdata = (Cols * MacroW)'(pend_data_q);

    // Pending write and forward
    always_ff @(posedge clk) begin
      pend_we_q <= we;
      if (we) begin
        pend_addr_q <= waddr;
        pend_data_q <= wdata;
      end
      if (re) begin
        rrow_q <= rrow;
        fwd_q  <= pend_we_q && (pend_addr_q == raddr);
      end
      if (re && pend_we_q && (pend_addr_q == raddr)) fwd_data_q <= pend_data_q;
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && (rrow == RowW'(r));
      assign row_we = pend_we_q && (wrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroD == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (rentry),
              .rdata_out(row_rdata[r][c*MacroW+:MacroW]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (wentry),
              .wdata_in (wide_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}})
          );
        end else if (MacroD == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (rentry),
              .rdata_out(row_rdata[r][c*MacroW+:MacroW]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (wentry),
              .wdata_in (wide_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (rentry),
              .rdata_out(row_rdata[r][c*MacroW+:MacroW]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (wentry),
              .wdata_in (wide_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}})
          );
        end
      end
    end

    assign rdata = fwd_q ? fwd_data_q : row_rdata[rrow_q][WIDTH-1:0];

  end else begin : g_flops

    // =========================================================================
    // Behavioural model and small files
    // =========================================================================

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_waddr_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);

endmodule
