// =============================================================================
// mc_ram_sp.sv : single-port RAM wrapper, whole-word writes
// =============================================================================

module mc_ram_sp #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 256,
    // Read only in macro builds
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          MACRO = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Read data is valid in the cycle after a read (ce high, we low) and is
  // undefined otherwise, as on the macros.

`ifdef MC_FAKERAM
  // Arrays above the flow's flip-flop array limit, and smaller ones on request
  localparam int unsigned MacroBits = 4096;
  localparam bit UseMacro = MACRO || (DEPTH * WIDTH > MacroBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro

    // =========================================================================
    // ASAP7 fakeram tiling: 256 x 256 or 64 x 256 macros
    // =========================================================================

    // A fakeram7_256x256 is smaller than two fakeram7_64x256 and needs no row
    // select, so any depth from 65 to 255 takes one partly used 256-entry macro
    localparam int unsigned MacroW = 256;
    localparam int unsigned MacroD = (DEPTH % 256 == 0 || (DEPTH > 64 && DEPTH < 256)) ? 256 : 64;
    localparam int unsigned MacroA = $clog2(MacroD);
    localparam int unsigned Rows = (DEPTH + MacroD - 1) / MacroD;
    localparam int unsigned Cols = (WIDTH + MacroW - 1) / MacroW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [       RowW-1:0] row;
    logic [       RowW-1:0] row_q;
    logic [     MacroA-1:0] entry;
    logic [Cols*MacroW-1:0] wide_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*MacroW-1:0] row_rdata  [Rows];
    /* verilator lint_on UNUSEDSIGNAL */

    if (Rows > 1) begin : g_rows_addr
      assign row = addr[AddrW-1:MacroA];
    end else begin : g_row_addr
      assign row = '0;
    end

    assign entry      = MacroA'(addr);
    assign wide_wdata = (Cols * MacroW)'(wdata);

    always_ff @(posedge clk) begin
      if (ce) row_q <= row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = ce && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroD == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(entry),
              .wd_in  (wide_wdata[c*MacroW+:MacroW]),
              .rd_out (row_rdata[r][c*MacroW+:MacroW])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(entry),
              .wd_in  (wide_wdata[c*MacroW+:MacroW]),
              .rd_out (row_rdata[r][c*MacroW+:MacroW])
          );
        end
      end
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];

  end else begin : g_flops

    // =========================================================================
    // Behavioural model and small arrays
    // =========================================================================

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_addr_range :
  assert property (@(posedge clk) ce |-> 32'(addr) < DEPTH);

endmodule
