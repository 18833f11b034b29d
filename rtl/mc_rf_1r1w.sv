// =============================================================================
// mc_rf_1r1w.sv : one-read one-write register file wrapper
// =============================================================================

module mc_rf_1r1w #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 64,
    parameter  bit          HOLD_WRITE = 1'b0,
    // Read only in macro builds
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          MACRO      = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrW      = $clog2(DEPTH)
) (
    input  logic             clk,
    // Only the held write has control state
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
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
  // Files above the flow's flip-flop array limit, and smaller ones on request
  localparam int unsigned MacroBits = 4096;
  localparam bit UseMacro = MACRO || (DEPTH * WIDTH > MacroBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // Macros always take the held write
  localparam bit Hold = HOLD_WRITE || UseMacro;

  logic             file_we;
  logic [AddrW-1:0] file_waddr;
  logic [WIDTH-1:0] file_wdata;
  logic [WIDTH-1:0] file_rdata;

  // ===========================================================================
  // Held write and forward
  // ===========================================================================

  if (Hold) begin : g_hold

    // Each write is held one cycle and applied in the next. A read of the
    // held entry takes the held word, which also keeps the write of the read
    // cycle out of the result. The macro needs this because it gives no order
    // between a read and a write of one entry at the same edge. Flip-flop files
    // use it to end a late write enable at one flop.
    logic             held_we;
    logic [AddrW-1:0] held_addr;
    logic [WIDTH-1:0] held_data;
    logic             forward_q;
    logic [WIDTH-1:0] forward_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_we   <= 1'b0;
        forward_q <= 1'b0;
      end else begin
        held_we <= we;
        if (re) forward_q <= held_we && (held_addr == raddr);
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        held_addr <= waddr;
        held_data <= wdata;
      end
      if (re && held_we && (held_addr == raddr)) forward_data_q <= held_data;
    end

    assign file_we    = held_we;
    assign file_waddr = held_addr;
    assign file_wdata = held_data;
    assign rdata      = forward_q ? forward_data_q : file_rdata;

  end else begin : g_direct

    assign file_we    = we;
    assign file_waddr = waddr;
    assign file_wdata = wdata;
    assign rdata      = file_rdata;

  end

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

    logic [       RowW-1:0] rrow;
    logic [       RowW-1:0] wrow;
    logic [       RowW-1:0] rrow_q;
    logic [     MacroA-1:0] rentry;
    logic [     MacroA-1:0] wentry;
    logic [Cols*MacroW-1:0] wide_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*MacroW-1:0] row_rdata  [Rows];
    /* verilator lint_on UNUSEDSIGNAL */

    if (Rows > 1) begin : g_rows_addr
      assign rrow = raddr[AddrW-1:MacroA];
      assign wrow = file_waddr[AddrW-1:MacroA];
    end else begin : g_row_addr
      assign rrow = '0;
      assign wrow = '0;
    end

    assign rentry     = MacroA'(raddr);
    assign wentry     = MacroA'(file_waddr);
    assign wide_wdata = (Cols * MacroW)'(file_wdata);

    always_ff @(posedge clk) begin
      if (re) rrow_q <= rrow;
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && (rrow == RowW'(r));
      assign row_we = file_we && (wrow == RowW'(r));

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

    assign file_rdata = row_rdata[rrow_q][WIDTH-1:0];

  end else begin : g_flops

    // =========================================================================
    // Behavioural model and small files
    // =========================================================================

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (file_we) mem[file_waddr] <= file_wdata;
    end

    always_ff @(posedge clk) begin
      if (re) file_rdata <= mem[raddr];
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_waddr_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);

  if (Hold) begin : g_hold_assert
    a_held_known :
    assert property (@(posedge clk) disable iff (!rst_n) g_hold.held_we |-> !$isunknown(
        g_hold.held_addr
    ));
  end

endmodule
