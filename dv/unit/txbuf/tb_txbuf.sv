// =============================================================================
// tb_txbuf.sv : staging buffer unit testbench
// =============================================================================

module tb_txbuf;
  import mc_pkg::*;

  localparam time ClockHalf = 1.5ns;

  // Small buffer: eight channels, 32 cells in four banks, so that banks run
  // out and beats are split across cycles.
  localparam mc_cfg_t CfgSmall = '{
      channels: 8,
      cred_bits: 12,
      seq_bits: 10,
      replay_entries: 256,
      replay_window: 256,
      tx_cells: 32,
      tx_banks: 4,
      rx_cells: 2048,
      rx_banks: 8,
      pack_queue_depth: 8,
      rx_rec_fifo_depth: 8,
      lanes: 8,
      deskew_words: 16,
      marker_interval: 4096,
      tx_resv_cells: 2,
      sideband: 0
  };

  logic              clk;
  int unsigned       seed;
  logic        [2:0] done;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  // ===========================================================================
  // Environments
  // ===========================================================================

  tb_txbuf_env #(
      .CFG   (CFG_A),
      .ACTIVE(24),
      .CYCLES(20000),
      .NAME  ("cfg_a")
  ) u_env_a (
      .clk (clk),
      .seed(seed),
      .done(done[0])
  );

  tb_txbuf_env #(
      .CFG   (CfgSmall),
      .ACTIVE(6),
      .CYCLES(20000),
      .NAME  ("cfg_small")
  ) u_env_small (
      .clk (clk),
      .seed(seed),
      .done(done[1])
  );

  tb_txbuf_env #(
      .CFG   (CFG_FORMAL),
      .ACTIVE(4),
      .CYCLES(10000),
      .NAME  ("cfg_formal")
  ) u_env_formal (
      .clk (clk),
      .seed(seed),
      .done(done[2])
  );

  initial begin
    wait (done == '1);
    $display("TEST PASSED seed %0d", seed);
    $finish;
  end

  // Cycle watchdog, far above the length of a passing run (about 23,000)
  localparam int unsigned WatchdogCycles = 200_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: environments done %b after %0d cycles", done, WatchdogCycles);
  end

endmodule
