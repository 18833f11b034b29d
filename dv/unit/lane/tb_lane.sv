// =============================================================================
// tb_lane.sv : lane transmit and receive test over two directions
// =============================================================================

module tb_lane;

  import mc_pkg::*;

  // Short marker interval so that every phase sees many markers
  function automatic mc_cfg_t test_cfg();
    mc_cfg_t cfg;
    cfg                 = CFG_A;
    cfg.marker_interval = 16;
    return cfg;
  endfunction

  localparam mc_cfg_t CFG_T = test_cfg();

  logic              clk;
  logic              rst_n;
  int unsigned       seed;
  logic        [2:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Reversed lanes with skew and gaps one way, shuffled lanes with none the other
  tb_lane_dir #(
      .CFG    (CFG_T),
      .DIR    (0),
      .SKEW   (16),
      .GAPS   (1),
      .REVERSE(1)
  ) u_dir0 (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[0])
  );

  tb_lane_dir #(
      .CFG    (CFG_T),
      .DIR    (1),
      .SKEW   (0),
      .GAPS   (0),
      .REVERSE(0)
  ) u_dir1 (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[1])
  );

  // Deskew FIFO alone at its full and empty boundaries
  tb_lane_deskew #(
      .CFG(CFG_T)
  ) u_deskew (
      .clk  (clk),
      .rst_n(rst_n),
      .seed (seed),
      .done (done[2])
  );

  initial begin
    wait (done == 3'b111);
    $display("TEST PASSED tb_lane seed %0d", seed);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
