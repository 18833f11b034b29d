// =============================================================================
// mc_ram_sp.sv : single-port RAM wrapper, whole-word writes
// =============================================================================

module mc_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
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

  // ===========================================================================
  // ASAP7 fakeram tiling: 256 x 256 or 64 x 256 macros
  // ===========================================================================

  localparam int unsigned MacroW = 256;
  localparam int unsigned MacroD = (DEPTH % 256 == 0) ? 256 : 64;
  localparam int unsigned MacroA = $clog2(MacroD);
  localparam int unsigned Rows   = DEPTH / MacroD;
  localparam int unsigned Cols   = (WIDTH + MacroW - 1) / MacroW;
  localparam int unsigned RowW   = (Rows > 1) ? $clog2(Rows) : 1;

  logic [RowW-1:0] row;
  logic [RowW-1:0] row_q;
  logic [Cols*MacroW-1:0] wide_wdata;
  logic [Cols*MacroW-1:0] row_rdata [Rows];

  assign wide_wdata = (Cols * MacroW)'(wdata);

  if (Rows > 1) begin : g_row
    assign row = addr[AddrW-1:MacroA];
  end else begin : g_one_row
    assign row = '0;
  end

  always_ff @(posedge clk) begin
    if (ce) row_q <= row;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Cols; c++) begin : g_cols
      if (MacroD == 256) begin : g_256
        fakeram7_256x256 u_macro (
            .clk   (clk),
            .ce_in (ce && (row == RowW'(r))),
            .we_in (we),
            .addr_in(addr[MacroA-1:0]),
            .wd_in (wide_wdata[c*MacroW+:MacroW]),
            .rd_out(row_rdata[r][c*MacroW+:MacroW])
        );
      end else begin : g_64
        fakeram7_64x256 u_macro (
            .clk   (clk),
            .ce_in (ce && (row == RowW'(r))),
            .we_in (we),
            .addr_in(addr[MacroA-1:0]),
            .wd_in (wide_wdata[c*MacroW+:MacroW]),
            .rd_out(row_rdata[r][c*MacroW+:MacroW])
        );
      end
    end
  end

  assign rdata = row_rdata[row_q][WIDTH-1:0];

`else

  // ===========================================================================
  // Behavioural model
  // ===========================================================================

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

`endif

endmodule
