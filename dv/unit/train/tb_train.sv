// =============================================================================
// tb_train.sv : bring-up, retrain and reset between two link ends
// =============================================================================

module tb_train;

  import mc_pkg::*;

  function automatic mc_cfg_t test_cfg();
    mc_cfg_t cfg;
    cfg                 = CFG_A;
    cfg.marker_interval = 64;
    return cfg;
  endfunction

  localparam mc_cfg_t CFG_T = test_cfg();

  logic        clk;
  logic        rst_a;
  logic        rst_b;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Two link ends and the wires between them
  // ===========================================================================

  mc_ctrl_t                       ctrl_a;
  mc_ctrl_t                       ctrl_b;
  logic                           replay_a;
  logic                           replay_b;
  logic         [Lanes*LaneW-1:0] ab_tx_data;
  logic                           ab_tx_valid;
  logic                           ab_tx_ready;
  logic         [Lanes*LaneW-1:0] ab_rx_data;
  logic         [      Lanes-1:0] ab_rx_valid;
  logic         [      Lanes-1:0] ab_rx_lock;
  logic         [Lanes*LaneW-1:0] ba_tx_data;
  logic                           ba_tx_valid;
  logic                           ba_tx_ready;
  logic         [Lanes*LaneW-1:0] ba_rx_data;
  logic         [      Lanes-1:0] ba_rx_valid;
  logic         [      Lanes-1:0] ba_rx_lock;
  logic         [      Lanes-1:0] dead_ab;
  logic         [      Lanes-1:0] dead_ba;
  logic                           drop_ab;
  logic                           drop_ba;
  logic                           bad_marker_ab;
  logic                           seen_exch;
  int unsigned                    extra_delay;
  int unsigned                    exch_ab;
  int unsigned                    exch_ba;
  int unsigned                    dropped_ab;
  int unsigned                    dropped_ba;

  mc_link_ctl_t                   link_a;
  mc_link_ctl_t                   link_b;
  mc_status_t                     status_a;
  mc_status_t                     status_b;
  mc_seq_t                        exp_a;
  mc_seq_t                        exp_b;
  int unsigned inits_a, resumes_a, ups_a, downs_a, retrains_a, timeouts_a, merr_a, cuts_a, data_a;
  int unsigned inits_b, resumes_b, ups_b, downs_b, retrains_b, timeouts_b, merr_b, cuts_b, data_b;

  tb_train_side #(
      .CFG (CFG_T),
      .SIDE(0)
  ) u_a (
      .clk           (clk),
      .rst_n         (rst_a),
      .ctrl          (ctrl_a),
      .replay_retrain(replay_a),
      .phy_tx_data   (ab_tx_data),
      .phy_tx_valid  (ab_tx_valid),
      .phy_tx_ready  (ab_tx_ready),
      .phy_rx_data   (ba_rx_data),
      .phy_rx_valid  (ba_rx_valid),
      .phy_rx_lock   (ba_rx_lock),
      .phy_rx_ready  (1'b1),
      .link          (link_a),
      .status        (status_a),
      .exp_seq       (exp_a),
      .inits         (inits_a),
      .resumes       (resumes_a),
      .ups           (ups_a),
      .downs         (downs_a),
      .retrains      (retrains_a),
      .timeouts      (timeouts_a),
      .marker_errs   (merr_a),
      .marker_cuts   (cuts_a),
      .data_rx       (data_a)
  );

  tb_train_side #(
      .CFG (CFG_T),
      .SIDE(1)
  ) u_b (
      .clk           (clk),
      .rst_n         (rst_b),
      .ctrl          (ctrl_b),
      .replay_retrain(replay_b),
      .phy_tx_data   (ba_tx_data),
      .phy_tx_valid  (ba_tx_valid),
      .phy_tx_ready  (ba_tx_ready),
      .phy_rx_data   (ab_rx_data),
      .phy_rx_valid  (ab_rx_valid),
      .phy_rx_lock   (ab_rx_lock),
      .phy_rx_ready  (1'b1),
      .link          (link_b),
      .status        (status_b),
      .exp_seq       (exp_b),
      .inits         (inits_b),
      .resumes       (resumes_b),
      .ups           (ups_b),
      .downs         (downs_b),
      .retrains      (retrains_b),
      .timeouts      (timeouts_b),
      .marker_errs   (merr_b),
      .marker_cuts   (cuts_b),
      .data_rx       (data_b)
  );

  tb_train_wire #(
      .DIR    (0),
      .SKEW   (16),
      .REVERSE(1)
  ) u_wire_ab (
      .clk         (clk),
      .seed        (seed),
      .tx_data     (ab_tx_data),
      .tx_valid    (ab_tx_valid),
      .tx_ready    (ab_tx_ready),
      .rx_data     (ab_rx_data),
      .rx_valid    (ab_rx_valid),
      .rx_lock     (ab_rx_lock),
      .extra_delay (extra_delay),
      .dead        (dead_ab),
      .drop_exch   (drop_ab),
      .seen_exch   (seen_exch),
      .bad_marker  (bad_marker_ab),
      .exch_seen   (exch_ab),
      .exch_dropped(dropped_ab)
  );

  tb_train_wire #(
      .DIR    (1),
      .SKEW   (9),
      .REVERSE(0)
  ) u_wire_ba (
      .clk         (clk),
      .seed        (seed),
      .tx_data     (ba_tx_data),
      .tx_valid    (ba_tx_valid),
      .tx_ready    (ba_tx_ready),
      .rx_data     (ba_rx_data),
      .rx_valid    (ba_rx_valid),
      .rx_lock     (ba_rx_lock),
      .extra_delay (extra_delay),
      .dead        (dead_ba),
      .drop_exch   (drop_ba),
      .seen_exch   (seen_exch),
      .bad_marker  (1'b0),
      .exch_seen   (exch_ba),
      .exch_dropped(dropped_ba)
  );

  // ===========================================================================
  // State machine alone: round restart as the exchange completes
  // ===========================================================================

  logic fsm_done;

  tb_train_fsm u_fsm_cycle (
      .clk (clk),
      .done(fsm_done)
  );

  // ===========================================================================
  // Resume points: each side goes back to what the peer expects
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_a && link_a.resume && link_a.peer_exp != exp_b)
      $fatal(1, "A resumes at %0d, B expects %0d", link_a.peer_exp, exp_b);
    if (rst_b && link_b.resume && link_b.peer_exp != exp_a)
      $fatal(1, "B resumes at %0d, A expects %0d", link_b.peer_exp, exp_a);
  end

  // ===========================================================================
  // Scenario
  // ===========================================================================

  int unsigned base_inits_a, base_inits_b, base_res_a, base_res_b, base_merr_b;
  int unsigned base_retrains_a, base_retrains_b;
  localparam int unsigned SecondOffsets[5] = '{13, 20, 30, 40, 50};
  localparam int unsigned SeenOffsets[9] = '{0, 8, 16, 24, 32, 42, 50, 58, 66};
  bit          was_up_a, was_up_b, request_b;
  int unsigned gap;

  function automatic mc_ctrl_t ctrl_default();
    mc_ctrl_t c;
    c                  = '0;
    c.link_enable      = 1'b1;
    c.replay_timer     = DefReplayTimer;
    c.nak_timer        = DefNakTimer;
    c.replay_limit     = DefReplayLimit;
    c.train_timeout    = 24'd4000;
    c.share_shift      = DefShareShift;
    c.release_idle     = DefReleaseIdle;
    c.release_floor    = DefReleaseFloor;
    c.marker_err_limit = DefMarkerErrLim;
    return c;
  endfunction

  task automatic snapshot();
    base_inits_a = inits_a;
    base_inits_b = inits_b;
    base_res_a   = resumes_a;
    base_res_b   = resumes_b;
  endtask

  task automatic expect_counts(string step, int init_a, int init_b, int res_a, int res_b);
    if (inits_a - base_inits_a != init_a || inits_b - base_inits_b != init_b ||
        resumes_a - base_res_a != res_a || resumes_b - base_res_b != res_b)
      $fatal(
          1,
          "%s: init %0d/%0d resume %0d/%0d, want %0d/%0d %0d/%0d",
          step,
          inits_a - base_inits_a,
          inits_b - base_inits_b,
          resumes_a - base_res_a,
          resumes_b - base_res_b,
          init_a,
          init_b,
          res_a,
          res_b
      );
  endtask

  // Link still up after a hold, with the given resumes and retrains on each end
  task automatic expect_held(string step, int unsigned hold, int unsigned rounds);
    repeat (hold) @(posedge clk);
    if (!link_a.active || !link_b.active) $fatal(1, "%s: link not held up", step);
    expect_counts(step, 0, 0, rounds, rounds);
    if (retrains_a - base_retrains_a != rounds || retrains_b - base_retrains_b != rounds)
      $fatal(1, "%s: %0d/%0d retrains, want %0d/%0d", step, retrains_a - base_retrains_a,
             retrains_b - base_retrains_b, rounds, rounds);
  endtask

  // The link must leave the active state on both ends
  task automatic wait_down(string step);
    int guard;
    guard = 0;
    while (link_a.active || link_b.active) begin
      @(posedge clk);
      if (++guard > 2000) $fatal(1, "%s: link did not go down", step);
    end
  endtask

  // Both ends active and data moving both ways
  task automatic wait_up(string step);
    int unsigned start_a;
    int unsigned start_b;
    int          guard;
    guard = 0;
    while (!(link_a.active && link_b.active)) begin
      @(posedge clk);
      if (++guard > 40000)
        $fatal(
            1, "%s: link not up (A %s, B %s)", step, status_a.state.name(), status_b.state.name()
        );
    end
    start_a = data_a;
    start_b = data_b;
    while (data_a < start_a + 200 || data_b < start_b + 200) begin
      @(posedge clk);
      if (!(link_a.active && link_b.active)) $fatal(1, "%s: link dropped", step);
      if (++guard > 40000) $fatal(1, "%s: no data (A %0d, B %0d)", step, data_a, data_b);
    end
    $display("%s: up after %0d cycles, widths A tx %s rx %s, B tx %s rx %s", step, guard,
             link_a.tx_width.name(), link_a.rx_width.name(), link_b.tx_width.name(),
             link_b.rx_width.name());
  endtask

  task automatic expect_widths(string step, mc_width_e ab, mc_width_e ba);
    if (link_a.tx_width != ab || link_b.rx_width != ab || link_b.tx_width != ba ||
        link_a.rx_width != ba || status_a.tx_width != ab || status_b.rx_width != ab)
      $fatal(
          1,
          "%s: widths A tx %s rx %s, B tx %s rx %s",
          step,
          link_a.tx_width.name(),
          link_a.rx_width.name(),
          link_b.tx_width.name(),
          link_b.rx_width.name()
      );
  endtask

  task automatic reset_side(bit side_b);
    if (side_b) rst_b <= 1'b0;
    else rst_a <= 1'b0;
    repeat (5) @(posedge clk);
    rst_a <= 1'b1;
    rst_b <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_a    = 1'b0;
    rst_b    = 1'b0;
    ctrl_a   = ctrl_default();
    ctrl_b   = ctrl_default();
    replay_a = 1'b0;
    replay_b = 1'b0;
    dead_ab  = '0;
    dead_ba  = '0;
    drop_ab  = 1'b0;
    drop_ba  = 1'b0;
    bad_marker_ab = 1'b0;
    seen_exch = 1'b0;
    extra_delay = 0;
    repeat (4) @(posedge clk);
    rst_a <= 1'b1;
    repeat ($urandom % 50) @(posedge clk);
    rst_b <= 1'b1;

    // Bring-up from reset
    snapshot();
    wait_up("bring-up");
    expect_counts("bring-up", 1, 1, 0, 0);
    expect_widths("bring-up", W_X8, W_X8);
    if (status_a.state != LS_ACTIVE || status_b.state != LS_ACTIVE || ups_a != 1 || ups_b != 1)
      $fatal(1, "bring-up: status or link-up events wrong");
    // Lanes from A to B are reversed, so B's receive lane r is logical lane 7 - r
    for (int r = 0; r < Lanes; r++) begin
      if (status_b.rx_lane_map[3*r+:3] != 3'(Lanes - 1 - r))
        $fatal(1, "bring-up: B lane map %h", status_b.rx_lane_map);
    end
    repeat (500) @(posedge clk);

    // Retrain from the register on A
    snapshot();
    ctrl_a.retrain_req <= 1'b1;
    @(posedge clk);
    ctrl_a.retrain_req <= 1'b0;
    repeat (5) @(posedge clk);
    if (link_a.active) $fatal(1, "register retrain: A still active");
    wait_down("register retrain");
    wait_up("register retrain");
    expect_counts("register retrain", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Retrain requested by replay on B
    snapshot();
    replay_b <= 1'b1;
    @(posedge clk);
    replay_b <= 1'b0;
    wait_down("replay retrain");
    wait_up("replay retrain");
    expect_counts("replay retrain", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Reset of B alone in mid-traffic
    snapshot();
    reset_side(1);
    base_inits_b = 0;
    base_res_b   = 0;
    wait_up("reset B");
    expect_counts("reset B", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Reset of A with its exchange words to B lost for a while
    snapshot();
    drop_ab <= 1'b1;
    reset_side(0);
    base_inits_a = 0;
    base_res_a   = 0;
    while (dropped_ab < 300) @(posedge clk);
    drop_ab <= 1'b0;
    wait_up("reset A, A to B exchange lost");
    expect_counts("reset A, A to B exchange lost", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Reset of A with B's exchange words to A lost for a while
    snapshot();
    drop_ba <= 1'b1;
    reset_side(0);
    base_inits_a = 0;
    base_res_a   = 0;
    while (dropped_ba < 300) @(posedge clk);
    drop_ba <= 1'b0;
    wait_up("reset A, B to A exchange lost");
    expect_counts("reset A, B to A exchange lost", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Lane lost from A to B: that direction degrades to x4
    snapshot();
    dead_ab[2] <= 1'b1;
    wait_down("lane lost");
    wait_up("lane lost");
    expect_counts("lane lost", 0, 0, 1, 1);
    expect_widths("lane lost", W_X4, W_X8);
    if (status_b.rx_lanes != 8'hDF || status_a.tx_lanes != 8'hFB)
      $fatal(1, "lane lost: lanes A tx %h, B rx %h", status_a.tx_lanes, status_b.rx_lanes);
    repeat (300) @(posedge clk);

    // Lane restored, then a retrain brings x8 back
    snapshot();
    dead_ab[2] <= 1'b0;
    repeat (100) @(posedge clk);
    ctrl_b.retrain_req <= 1'b1;
    @(posedge clk);
    ctrl_b.retrain_req <= 1'b0;
    wait_down("lane restored");
    wait_up("lane restored");
    expect_counts("lane restored", 0, 0, 1, 1);
    expect_widths("lane restored", W_X8, W_X8);
    repeat (300) @(posedge clk);

    // Markers damaged on one lane from A to B: B retrains at the error limit
    snapshot();
    base_merr_b = merr_b;
    bad_marker_ab <= 1'b1;
    wait_down("marker errors");
    bad_marker_ab <= 1'b0;
    if (merr_b - base_merr_b != int'(DefMarkerErrLim))
      $fatal(1, "marker errors: %0d events, want %0d", merr_b - base_merr_b, DefMarkerErrLim);
    wait_up("marker errors");
    expect_counts("marker errors", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Five lanes lost from A to B: that direction runs at x2
    snapshot();
    dead_ab <= 8'b1101_1010;
    wait_down("five lanes lost");
    wait_up("five lanes lost");
    expect_counts("five lanes lost", 0, 0, 1, 1);
    expect_widths("five lanes lost", W_X2, W_X8);
    if (status_a.tx_lanes != 8'b0010_0101)
      $fatal(1, "five lanes lost: A tx lanes %h", status_a.tx_lanes);
    dead_ab <= '0;
    repeat (100) @(posedge clk);
    snapshot();
    ctrl_a.retrain_req <= 1'b1;
    @(posedge clk);
    ctrl_a.retrain_req <= 1'b0;
    wait_down("lanes back");
    wait_up("lanes back");
    expect_counts("lanes back", 0, 0, 1, 1);
    expect_widths("lanes back", W_X8, W_X8);
    repeat (300) @(posedge clk);

    // Link disabled on A: B times out, both resume when it returns
    snapshot();
    ctrl_a.link_enable <= 1'b0;
    repeat (9000) @(posedge clk);
    if (link_a.active || link_b.active || status_a.state != LS_DOWN)
      $fatal(1, "disable: A %s, B %s", status_a.state.name(), status_b.state.name());
    if (timeouts_b == 0) $fatal(1, "disable: B reported no training timeout");

    // Lanes of 96 cycles or more each way from here on
    extra_delay = 76;
    repeat (200) @(posedge clk);
    ctrl_a.link_enable <= 1'b1;
    wait_up("enable");
    expect_counts("enable", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Retrain written while the peer's last exchange words are on the lanes.
    // The end that went active first is the one that still receives them.
    ctrl_a.retrain_req <= 1'b1;
    @(posedge clk);
    ctrl_a.retrain_req <= 1'b0;
    wait_down("trailing words, first round");
    was_up_a = 0;
    was_up_b = 0;
    while (!(link_a.active && link_b.active)) begin
      was_up_a = link_a.active;
      was_up_b = link_b.active;
      @(posedge clk);
    end
    request_b = was_up_b && !was_up_a;
    snapshot();
    base_retrains_a = retrains_a;
    base_retrains_b = retrains_b;
    repeat (13 + $urandom % 38) @(posedge clk);
    if (!link_a.active || !link_b.active) $fatal(1, "trailing words: link dropped before the request");
    if (request_b) ctrl_b.retrain_req <= 1'b1;
    else ctrl_a.retrain_req <= 1'b1;
    @(posedge clk);
    ctrl_a.retrain_req <= 1'b0;
    ctrl_b.retrain_req <= 1'b0;
    $display("trailing words: retrain written on %s", request_b ? "B" : "A");
    wait_down("trailing words");
    wait_up("trailing words");
    expect_held("trailing words", 3000, 1);

    // A second request on A soon after B's first flit of a retrain. A's lanes
    // keep lock and still carry B's last exchange words, on which its
    // alignment can finish, so seen must wait for a training word of B.
    foreach (SecondOffsets[k]) begin
      string step;
      step = $sformatf("second request %0d cycles after B's first flit", SecondOffsets[k]);
      snapshot();
      base_retrains_a = retrains_a;
      base_retrains_b = retrains_b;
      ctrl_a.retrain_req <= 1'b1;
      @(posedge clk);
      ctrl_a.retrain_req <= 1'b0;
      wait_down(step);
      while (!link_b.active) @(posedge clk);
      repeat (SecondOffsets[k]) @(posedge clk);
      if (!link_a.active) $fatal(1, "%s: A not active for the second request", step);
      ctrl_a.retrain_req <= 1'b1;
      @(posedge clk);
      ctrl_a.retrain_req <= 1'b0;
      repeat (5) @(posedge clk);
      wait_up(step);
      expect_held(step, 2000, 2);
    end

    // Exchange words with seen set from here on. The end that went active
    // first retrains while the other end's last exchange words, seen set, are
    // still on its receive lanes, and must ignore their seen bit.
    seen_exch = 1'b1;
    foreach (SeenOffsets[k]) begin
      string step;
      step = $sformatf("seen in exchange words, retrain %0d cycles after the second end",
                       SeenOffsets[k]);

      // Fresh round with both ends active
      ctrl_a.retrain_req <= 1'b1;
      @(posedge clk);
      ctrl_a.retrain_req <= 1'b0;
      wait_down(step);
      while (!link_a.active && !link_b.active) @(posedge clk);
      request_b = link_b.active && !link_a.active;
      gap = 0;
      while (!(link_a.active && link_b.active)) begin
        @(posedge clk);
        gap++;
      end

      // Retrain on the first end
      snapshot();
      base_retrains_a = retrains_a;
      base_retrains_b = retrains_b;
      repeat (SeenOffsets[k]) @(posedge clk);
      if (!link_a.active || !link_b.active) $fatal(1, "%s: link dropped before the request", step);
      if (request_b) ctrl_b.retrain_req <= 1'b1;
      else ctrl_a.retrain_req <= 1'b1;
      @(posedge clk);
      ctrl_a.retrain_req <= 1'b0;
      ctrl_b.retrain_req <= 1'b0;
      $display("%s: written on %s, %0d cycles after it went active", step, request_b ? "B" : "A",
               gap + SeenOffsets[k]);

      wait_down(step);
      wait_up(step);
      expect_held(step, 2000, 1);
    end

    if (!fsm_done) $fatal(1, "state machine test did not finish");
    if (merr_a != cuts_a || merr_b - cuts_b != int'(DefMarkerErrLim))
      $fatal(1, "marker errors %0d/%0d, %0d/%0d on retrain cuts", merr_a, merr_b, cuts_a, cuts_b);
    $display(
        "events A: %0d up %0d down %0d retrain %0d timeout; B: %0d up %0d down %0d retrain %0d timeout",
        ups_a, downs_a, retrains_a, timeouts_a, ups_b, downs_b, retrains_b, timeouts_b);
    $display("TEST PASSED tb_train seed %0d", seed);
    $finish;
  end

endmodule
