// =============================================================================
// tb_mem.sv : unit testbench of the RAM and register file wrappers
// =============================================================================

module tb_mem;

  // ===========================================================================
  // Shapes
  // ===========================================================================

  // Register files: receive links (128 x 64 tiles in depth), staging headers
  // (flip-flops with the held write), tilings in width and in an uneven depth,
  // a macro asked for the held write, plain flip-flops, and small files forced
  // into macros (staging near links and class, and a 32 x 46 tile)
  localparam int unsigned RfShapes = 10;
  localparam int unsigned RfDepth[RfShapes] = '{2048, 128, 64, 48, 200, 200, 64, 128, 128, 24};
  localparam int unsigned RfWidth[RfShapes] = '{32, 20, 100, 90, 70, 70, 16, 11, 1, 8};
  localparam bit RfHold[RfShapes] = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0};
  localparam bit RfMacro[RfShapes] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};

  // RAMs: receive banks, staging banks, replay of both builds, an uneven
  // tiling, a small array in flip-flops and a small array forced into a macro
  localparam int unsigned RamShapes = 7;
  localparam int unsigned RamDepth[RamShapes] = '{256, 128, 256, 512, 100, 16, 16};
  localparam int unsigned RamWidth[RamShapes] = '{256, 256, 416, 416, 300, 32, 32};
  localparam bit RamMacro[RamShapes] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 4 * Cycles;

  // ===========================================================================
  // Clock and checkers
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  int   seed;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > int'(WatchdogCycles))
      $fatal(1, "watchdog: no finish in %0d cycles", WatchdogCycles);
  end

  logic [ RfShapes-1:0] rf_done;
  int                   rf_errors    [ RfShapes];
  int                   rf_collisions[ RfShapes];
  int                   rf_follows   [ RfShapes];
  int                   rf_checks    [ RfShapes];
  logic [RamShapes-1:0] ram_done;
  int                   ram_errors   [RamShapes];
  int                   ram_follows  [RamShapes];
  int                   ram_checks   [RamShapes];

  for (genvar i = 0; i < RfShapes; i++) begin : g_rf
    tb_mem_rf #(
        .DEPTH     (RfDepth[i]),
        .WIDTH     (RfWidth[i]),
        .HOLD_WRITE(RfHold[i]),
        .MACRO     (RfMacro[i]),
        .CYCLES    (Cycles)
    ) u_check (
        .clk       (clk),
        .rst_n     (rst_n),
        .run       (run),
        .done      (rf_done[i]),
        .errors    (rf_errors[i]),
        .collisions(rf_collisions[i]),
        .follows   (rf_follows[i]),
        .checks    (rf_checks[i])
    );
  end

  for (genvar i = 0; i < RamShapes; i++) begin : g_ram
    tb_mem_ram #(
        .DEPTH (RamDepth[i]),
        .WIDTH (RamWidth[i]),
        .MACRO (RamMacro[i]),
        .CYCLES(Cycles)
    ) u_check (
        .clk    (clk),
        .run    (run),
        .done   (ram_done[i]),
        .errors (ram_errors[i]),
        .follows(ram_follows[i]),
        .checks (ram_checks[i])
    );
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int errors;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

`ifndef MC_FAKERAM
    $fatal(1, "the wrappers must be built with MC_FAKERAM");
`endif

    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run = 1'b1;
    wait (rf_done == '1 && ram_done == '1);
    @(posedge clk);

    for (int i = 0; i < int'(RfShapes); i++) begin
      $display(
          "rf %0dx%0d hold %0d macro %0d: %0d reads, %0d same-cycle writes, %0d reads after a write",
          RfDepth[i], RfWidth[i], RfHold[i], RfMacro[i], rf_checks[i], rf_collisions[i],
          rf_follows[i]);
      errors += rf_errors[i];
      if (rf_checks[i] < int'(Cycles) / 4 || rf_collisions[i] == 0 || rf_follows[i] == 0) begin
        $display("ERROR rf %0dx%0d: traffic missed a case", RfDepth[i], RfWidth[i]);
        errors++;
      end
    end
    for (int i = 0; i < int'(RamShapes); i++) begin
      $display("ram %0dx%0d: %0d reads checked, %0d reads after a write", RamDepth[i], RamWidth[i],
               ram_checks[i], ram_follows[i]);
      errors += ram_errors[i];
      if (ram_checks[i] < int'(Cycles) / 8 || ram_follows[i] == 0) begin
        $display("ERROR ram %0dx%0d: traffic missed a case", RamDepth[i], RamWidth[i]);
        errors++;
      end
    end

    // Each shape must land on its intended branch
    if ($bits(g_rf[0].u_check.dut.g_hold.held_data) != RfWidth[0]) errors++;
    if ($bits(g_rf[0].u_check.dut.g_macro.wide_wdata) < RfWidth[0]) errors++;
    if ($bits(g_rf[1].u_check.dut.g_hold.held_data) != RfWidth[1]) errors++;
    if ($bits(g_rf[1].u_check.dut.g_flops.mem[0]) != RfWidth[1]) errors++;
    if ($bits(g_rf[5].u_check.dut.g_macro.wide_wdata) < RfWidth[5]) errors++;
    if ($bits(g_rf[6].u_check.dut.g_flops.mem[0]) != RfWidth[6]) errors++;
    if ($bits(g_ram[0].u_check.dut.g_macro.row_q) == 0) errors++;
    if ($bits(g_rf[7].u_check.dut.g_macro.wide_wdata) != 64) errors++;
    if ($bits(g_rf[8].u_check.dut.g_macro.wide_wdata) != 64) errors++;
    if ($bits(g_rf[9].u_check.dut.g_macro.wide_wdata) != 46) errors++;
    if ($bits(g_ram[6].u_check.dut.g_macro.row_q) == 0) errors++;

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED seed %0d", seed);
    $finish;
  end

endmodule
