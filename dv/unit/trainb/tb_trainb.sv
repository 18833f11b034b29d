// =============================================================================
// tb_trainb.sv : build B bring-up, retrain, resets and degrade
// =============================================================================

module tb_trainb;

  import mc_pkg::*;

  function automatic mc_cfg_t test_cfg();
    mc_cfg_t cfg;
    cfg                 = CFG_B;
    cfg.marker_interval = 64;
    return cfg;
  endfunction

  localparam mc_cfg_t CFG_T = test_cfg();
  localparam int unsigned Watchdog = 600000;
  localparam int unsigned TrailOffsets[8] = '{1, 10, 20, 30, 40, 50, 60, 75};
  localparam int unsigned TrailMin = 40;
  localparam int unsigned Stretch = 2000;

  logic        clk;
  logic        rst_t;
  logic        rst_r;
  int unsigned seed;
  longint      cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Transmitting end, receiving end, lanes and sideband
  // ===========================================================================

  mc_ctrl_t                       ctrl_t;
  mc_ctrl_t                       ctrl_r;
  logic                           replay_t;
  logic         [Lanes*LaneW-1:0] tx_data;
  logic                           tx_valid;
  logic                           tx_ready;
  logic         [Lanes*LaneW-1:0] rx_data;
  logic         [      Lanes-1:0] rx_valid;
  logic         [      Lanes-1:0] rx_lock;
  logic         [      Lanes-1:0] dead;
  logic                           drop_exch;
  logic                           seen_exch;
  logic                           bad_marker;
  int unsigned                    extra_delay;
  int unsigned                    exch_seen;
  int unsigned                    exch_dropped;
  logic                           sb_en;
  mc_sb_train_t                   sb_body;
  logic                           sb_train_valid;
  mc_sb_train_t                   sb_train;
  logic                           sb_normal_valid;
  logic                           sb_drop;
  logic         [            1:0] sb_reserved_kind;
  int unsigned                    sb_train_frames;
  int unsigned                    sb_dropped;
  int unsigned                    sb_reserved;

  mc_link_ctl_t link_t;
  mc_link_ctl_t link_r;
  mc_status_t   status_t;
  mc_status_t   status_r;
  mc_seq_t      exp_r;
  int unsigned inits_t, resumes_t, ups_t, retrains_t, timeouts_t, data_t;
  int unsigned inits_r, resumes_r, ups_r, retrains_r, timeouts_r, merr_r, data_r;

  tb_trainb_tx_end #(
      .CFG(CFG_T)
  ) u_t (
      .clk            (clk),
      .rst_n          (rst_t),
      .ctrl           (ctrl_t),
      .replay_retrain (replay_t),
      .phy_tx_data    (tx_data),
      .phy_tx_valid   (tx_valid),
      .phy_tx_ready   (tx_ready),
      .sb_train_valid (sb_train_valid),
      .sb_train       (sb_train),
      .sb_normal_valid(sb_normal_valid),
      .link           (link_t),
      .status         (status_t),
      .inits          (inits_t),
      .resumes        (resumes_t),
      .ups            (ups_t),
      .retrains       (retrains_t),
      .timeouts       (timeouts_t),
      .data_tx        (data_t)
  );

  tb_trainb_rx_end #(
      .CFG(CFG_T)
  ) u_r (
      .clk         (clk),
      .rst_n       (rst_r),
      .ctrl        (ctrl_r),
      .phy_rx_data (rx_data),
      .phy_rx_valid(rx_valid),
      .phy_rx_lock (rx_lock),
      .sb_train_en (sb_en),
      .sb_train    (sb_body),
      .link        (link_r),
      .status      (status_r),
      .exp_seq     (exp_r),
      .inits       (inits_r),
      .resumes     (resumes_r),
      .ups         (ups_r),
      .retrains    (retrains_r),
      .timeouts    (timeouts_r),
      .marker_errs (merr_r),
      .data_rx     (data_r)
  );

  tb_train_wire #(
      .DIR    (0),
      .SKEW   (16),
      .REVERSE(1)
  ) u_wire (
      .clk         (clk),
      .seed        (seed),
      .tx_data     (tx_data),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .rx_data     (rx_data),
      .rx_valid    (rx_valid),
      .rx_lock     (rx_lock),
      .extra_delay (extra_delay),
      .dead        (dead),
      .drop_exch   (drop_exch),
      .seen_exch   (seen_exch),
      .bad_marker  (bad_marker),
      .exch_seen   (exch_seen),
      .exch_dropped(exch_dropped)
  );

  tb_trainb_sideband u_sideband (
      .clk            (clk),
      .rx_rst_n       (rst_r),
      .tx_rst_n       (rst_t),
      .train_en       (sb_en),
      .train_body     (sb_body),
      .train_valid    (sb_train_valid),
      .train_out      (sb_train),
      .normal_valid   (sb_normal_valid),
      .drop           (sb_drop),
      .reserved_kind  (sb_reserved_kind),
      .train_frames   (sb_train_frames),
      .dropped        (sb_dropped),
      .reserved_frames(sb_reserved)
  );

  // ===========================================================================
  // Resume point: the transmitting end goes back to the receiver's E
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_t && link_t.resume && link_t.peer_exp != exp_r)
      $fatal(1, "transmitter resumes at %0d, receiver expects %0d", link_t.peer_exp, exp_r);
  end

  // ===========================================================================
  // Trailing exchange words and reserved frames
  // ===========================================================================

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  longint last_exch_r;
  longint up_cycle_t;
  longint up_cycle_r;
  bit     reserved_watch;

  // Last cycle in which an exchange word reached the receive lanes
  always @(posedge clk) begin
    column_t words;
    words = rx_data;
    for (int r = 0; r < Lanes; r++) begin
      if (rx_valid[r] && tb_lane_fmt::tb_kind(words[r]) == 1)
        last_exch_r <= cycle;
    end
    if (link_t.active && !$past(link_t.active)) up_cycle_t <= cycle;
    if (link_r.active && !$past(link_r.active)) up_cycle_r <= cycle;
  end

  // While only reserved frames arrive, the transmitter stays in discovery
  always @(posedge clk) begin
    column_t words;
    words = tx_data;
    if (reserved_watch && rst_t) begin
      if (link_t.active || link_t.init || link_t.resume || status_t.state == LS_EXCHANGE)
        $fatal(1, "reserved frames: transmitter in %s", status_t.state.name());
      for (int p = 0; p < Lanes; p++) begin
        if (tx_valid && tx_ready && tb_lane_fmt::tb_is_train(words[p])) begin
          if (tb_lane_fmt::tb_kind(words[p]) == 1) $fatal(1, "reserved frames: exchange word sent");
          if (words[p][tb_lane_fmt::TbSeenBit])
            $fatal(1, "reserved frames: training word with seen set sent");
        end
      end
    end
  end

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================

  int unsigned base_inits_t, base_inits_r, base_res_t, base_res_r;
  int unsigned base_retrains_t, base_retrains_r;
  int unsigned trail_rounds;
  longint      start;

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
    base_inits_t = inits_t;
    base_inits_r = inits_r;
    base_res_t   = resumes_t;
    base_res_r   = resumes_r;
  endtask

  task automatic expect_counts(string step, int init_t, int init_r, int res_t, int res_r);
    if (inits_t - base_inits_t != init_t || inits_r - base_inits_r != init_r ||
        resumes_t - base_res_t != res_t || resumes_r - base_res_r != res_r)
      $fatal(1, "%s: init %0d/%0d resume %0d/%0d, want %0d/%0d %0d/%0d", step,
             inits_t - base_inits_t, inits_r - base_inits_r, resumes_t - base_res_t,
             resumes_r - base_res_r, init_t, init_r, res_t, res_r);
  endtask

  task automatic wait_down(string step);
    int guard;
    guard = 0;
    while (link_t.active || link_r.active) begin
      @(posedge clk);
      if (++guard > 4000) $fatal(1, "%s: link did not go down", step);
    end
  endtask

  // Both ends active and data moving
  task automatic wait_up(string step);
    int unsigned start;
    int          guard;
    guard = 0;
    while (!(link_t.active && link_r.active)) begin
      @(posedge clk);
      if (++guard > 40000)
        $fatal(1, "%s: link not up (T %s, R %s)", step, status_t.state.name(),
               status_r.state.name());
    end
    start = data_r;
    while (data_r < start + 300) begin
      @(posedge clk);
      if (!(link_t.active && link_r.active)) $fatal(1, "%s: link dropped", step);
      if (++guard > 40000) $fatal(1, "%s: no data (%0d flits)", step, data_r - start);
    end
    $display("%s: up after %0d cycles at %s, rx lanes %h", step, guard, link_t.tx_width.name(),
             status_r.rx_lanes);
  endtask

  // Link still up after a hold, with one resume and one retrain at each end
  task automatic expect_held(string step);
    repeat (3000) @(posedge clk);
    if (!link_t.active || !link_r.active) $fatal(1, "%s: link not held up", step);
    expect_counts(step, 0, 0, 1, 1);
    if (retrains_t - base_retrains_t != 1 || retrains_r - base_retrains_r != 1)
      $fatal(1, "%s: %0d/%0d retrains, want 1/1", step, retrains_t - base_retrains_t,
             retrains_r - base_retrains_r);
  endtask

  // Training frames delivered with a reserved kind for a stretch, in which
  // the transmitter must stay in discovery
  task automatic reserved_stretch();
    int unsigned base_reserved = sb_reserved;
    reserved_watch = 1;
    repeat (Stretch) @(posedge clk);
    reserved_watch = 0;
    if (sb_reserved - base_reserved < 40)
      $fatal(1, "reserved kind %0d: %0d frames", sb_reserved_kind, sb_reserved - base_reserved);
    sb_reserved_kind <= 2'd0;
  endtask

  task automatic expect_width(string step, mc_width_e width);
    if (link_t.tx_width != width || link_r.rx_width != width || status_t.tx_width != width ||
        status_r.rx_width != width)
      $fatal(1, "%s: widths tx %s rx %s", step, link_t.tx_width.name(), link_r.rx_width.name());
  endtask

  task automatic reset_end(bit receiver);
    if (receiver) rst_r <= 1'b0;
    else rst_t <= 1'b0;
    repeat (5) @(posedge clk);
    rst_t <= 1'b1;
    rst_r <= 1'b1;
  endtask

  task automatic pulse_retrain(bit receiver);
    if (receiver) ctrl_r.retrain_req <= 1'b1;
    else ctrl_t.retrain_req <= 1'b1;
    @(posedge clk);
    ctrl_r.retrain_req <= 1'b0;
    ctrl_t.retrain_req <= 1'b0;
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle            = 0;
    rst_t            = 1'b0;
    rst_r            = 1'b0;
    ctrl_t           = ctrl_default();
    ctrl_r           = ctrl_default();
    replay_t         = 1'b0;
    dead             = '0;
    drop_exch        = 1'b0;
    seen_exch        = 1'b0;
    bad_marker       = 1'b0;
    extra_delay      = 0;
    sb_drop          = 1'b0;
    sb_reserved_kind = 2'd0;
    reserved_watch   = 0;
    last_exch_r      = 0;
    repeat (4) @(posedge clk);
    if ($urandom % 2 == 0) rst_t <= 1'b1;
    else rst_r <= 1'b1;
    repeat ($urandom % 50) @(posedge clk);
    rst_t <= 1'b1;
    rst_r <= 1'b1;

    // Bring-up from reset
    snapshot();
    wait_up("bring-up");
    expect_counts("bring-up", 1, 1, 0, 0);
    expect_width("bring-up", W_X8);
    if (status_t.state != LS_ACTIVE || status_r.state != LS_ACTIVE || ups_t != 1 || ups_r != 1)
      $fatal(1, "bring-up: status or link-up events wrong");
    if (status_t.tx_lanes != 8'hFF || status_r.rx_lanes != 8'hFF)
      $fatal(1, "bring-up: lanes tx %h rx %h", status_t.tx_lanes, status_r.rx_lanes);
    for (int r = 0; r < Lanes; r++) begin
      if (status_r.rx_lane_map[3*r+:3] != 3'(Lanes - 1 - r))
        $fatal(1, "bring-up: lane map %h", status_r.rx_lane_map);
    end
    repeat (500) @(posedge clk);

    // Retrain from the register of each end, and from replay
    snapshot();
    pulse_retrain(0);
    wait_down("retrain at tx");
    wait_up("retrain at tx");
    expect_counts("retrain at tx", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    snapshot();
    pulse_retrain(1);
    wait_down("retrain at rx");
    wait_up("retrain at rx");
    expect_counts("retrain at rx", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    snapshot();
    replay_t <= 1'b1;
    @(posedge clk);
    replay_t <= 1'b0;
    wait_down("replay retrain");
    wait_up("replay retrain");
    expect_counts("replay retrain", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Sideband frames lost while active: no retrain
    snapshot();
    sb_drop <= 1'b1;
    repeat (400) @(posedge clk);
    sb_drop <= 1'b0;
    repeat (200) @(posedge clk);
    if (!link_t.active || !link_r.active) $fatal(1, "sideband loss: link went down");
    expect_counts("sideband loss", 0, 0, 0, 0);

    // Reset of each end alone under traffic
    snapshot();
    reset_end(1);
    base_inits_r = 0;
    base_res_r   = 0;
    wait_up("reset rx");
    expect_counts("reset rx", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    snapshot();
    reset_end(0);
    base_inits_t = 0;
    base_res_t   = 0;
    wait_up("reset tx");
    expect_counts("reset tx", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Reset of the transmitter with its exchange words lost for a while
    snapshot();
    drop_exch <= 1'b1;
    reset_end(0);
    base_inits_t = 0;
    base_res_t   = 0;
    while (exch_dropped < 300) @(posedge clk);
    drop_exch <= 1'b0;
    wait_up("reset tx, exchange words lost");
    expect_counts("reset tx, exchange words lost", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Reset of the receiver with its training frames lost for a while
    snapshot();
    sb_drop <= 1'b1;
    reset_end(1);
    base_inits_r = 0;
    base_res_r   = 0;
    repeat (3000) @(posedge clk);
    sb_drop <= 1'b0;
    wait_up("reset rx, frames lost");
    expect_counts("reset rx, frames lost", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // One lane lost: x4
    snapshot();
    dead[2] <= 1'b1;
    wait_down("lane lost");
    wait_up("lane lost");
    expect_counts("lane lost", 0, 0, 1, 1);
    expect_width("lane lost", W_X4);
    if (status_r.rx_lanes != 8'hDF || status_t.tx_lanes != 8'hFB)
      $fatal(1, "lane lost: lanes tx %h rx %h", status_t.tx_lanes, status_r.rx_lanes);
    repeat (300) @(posedge clk);

    snapshot();
    dead[2] <= 1'b0;
    repeat (100) @(posedge clk);
    pulse_retrain(1);
    wait_down("lane restored");
    wait_up("lane restored");
    expect_counts("lane restored", 0, 0, 1, 1);
    expect_width("lane restored", W_X8);
    repeat (300) @(posedge clk);

    // Markers damaged on one lane: the receiver retrains at the error limit
    snapshot();
    bad_marker <= 1'b1;
    wait_down("marker errors");
    bad_marker <= 1'b0;
    wait_up("marker errors");
    expect_counts("marker errors", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Five lanes lost: x2
    snapshot();
    dead <= 8'b1101_1010;
    wait_down("five lanes lost");
    wait_up("five lanes lost");
    expect_counts("five lanes lost", 0, 0, 1, 1);
    expect_width("five lanes lost", W_X2);
    if (status_t.tx_lanes != 8'b0010_0101) $fatal(1, "five lanes lost: tx lanes %h", status_t.tx_lanes);
    dead <= '0;
    repeat (100) @(posedge clk);
    snapshot();
    pulse_retrain(0);
    wait_down("lanes back");
    wait_up("lanes back");
    expect_counts("lanes back", 0, 0, 1, 1);
    expect_width("lanes back", W_X8);
    repeat (300) @(posedge clk);

    // Link disabled on the transmitter: the receiver times out
    snapshot();
    ctrl_t.link_enable <= 1'b0;
    repeat (9000) @(posedge clk);
    if (link_t.active || link_r.active || status_t.state != LS_DOWN)
      $fatal(1, "disable: T %s, R %s", status_t.state.name(), status_r.state.name());
    if (timeouts_r == 0) $fatal(1, "disable: receiver reported no training timeout");
    ctrl_t.link_enable <= 1'b1;
    wait_up("enable");
    expect_counts("enable", 0, 0, 1, 1);

    // Link disabled on the receiver: the transmitter times out
    snapshot();
    ctrl_r.link_enable <= 1'b0;
    repeat (9000) @(posedge clk);
    if (link_t.active || link_r.active || status_r.state != LS_DOWN)
      $fatal(1, "disable rx: T %s, R %s", status_t.state.name(), status_r.state.name());
    if (timeouts_t == 0) $fatal(1, "disable rx: transmitter reported no training timeout");

    // Lanes of 96 cycles or more from here on
    extra_delay = 76;
    repeat (200) @(posedge clk);
    ctrl_r.link_enable <= 1'b1;
    wait_up("enable rx");
    expect_counts("enable rx", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    // Both ends reset, a retrain request in the quiet time, the receiver
    // reset at cycle 921 and lane 5 without lock from cycle 2,248
    rst_t <= 1'b0;
    rst_r <= 1'b0;
    repeat (5) @(posedge clk);
    rst_t <= 1'b1;
    rst_r <= 1'b1;
    start = cycle;
    while (cycle < start + 400) @(posedge clk);
    pulse_retrain(0);
    while (cycle < start + 921) @(posedge clk);
    rst_r <= 1'b0;
    repeat (5) @(posedge clk);
    rst_r <= 1'b1;
    while (cycle < start + 2248) @(posedge clk);
    dead[5] <= 1'b1;
    repeat (300) @(posedge clk);
    dead[5] <= 1'b0;
    wait_up("reset replay");
    base_retrains_t = retrains_t;
    base_retrains_r = retrains_r;
    repeat (5000) @(posedge clk);
    if (!link_t.active || !link_r.active || retrains_t != base_retrains_t ||
        retrains_r != base_retrains_r)
      $fatal(1, "reset replay: %0d/%0d retrains while up, T %s, R %s", retrains_t - base_retrains_t,
             retrains_r - base_retrains_r, status_t.state.name(), status_r.state.name());

    // Retrain written at the receiver as soon as the link is back after a
    // loss of lock: one round, then the link stays up
    dead[2] <= 1'b1;
    wait_down("lock lost, then retrain");
    while (!(link_t.active && link_r.active)) @(posedge clk);
    snapshot();
    base_retrains_t = retrains_t;
    base_retrains_r = retrains_r;
    pulse_retrain(1);
    wait_down("retrain after lock lost");
    wait_up("retrain after lock lost");
    expect_held("retrain after lock lost");

    // The transmitter's exchange words carry seen set from here on. A
    // retrain at the receiver in the first cycles of each round finds the
    // transmitter's last exchange words still on its lanes.
    dead[2]   <= 1'b0;
    seen_exch <= 1'b1;
    trail_rounds = 0;
    repeat (100) @(posedge clk);
    foreach (TrailOffsets[k]) begin
      string  step;
      longint request;
      longint tail;
      step = $sformatf("retrain at rx %0d cycles after link up", TrailOffsets[k]);
      pulse_retrain(k % 2);
      wait_down(step);
      while (!(link_t.active && link_r.active)) @(posedge clk);
      snapshot();
      base_retrains_t = retrains_t;
      base_retrains_r = retrains_r;
      repeat (TrailOffsets[k]) @(posedge clk);
      if (!link_t.active || !link_r.active) $fatal(1, "%s: link dropped before the request", step);
      request = cycle;
      pulse_retrain(1);
      repeat (150) @(posedge clk);
      tail = last_exch_r - request;
      if (tail >= TrailMin) trail_rounds++;
      $display("%s: tx up at %0d, rx up at %0d, exchange words until %0d, relative to the request",
               step, up_cycle_t - request, up_cycle_r - request, tail);
      wait_up(step);
      expect_width(step, W_X8);
      expect_held(step);
    end

    // Alignment on kept lock takes about 35 cycles, so the rounds count only
    // when exchange words were still arriving 40 cycles after the request
    if (trail_rounds < $size(TrailOffsets) / 2)
      $fatal(1, "retrain at rx: exchange words outlasted alignment in only %0d of %0d rounds",
             trail_rounds, $size(TrailOffsets));

    // Training frames of the receiver delivered with reserved kind 2 through
    // a bring-up from reset of both ends
    sb_reserved_kind <= 2'd2;
    rst_t <= 1'b0;
    rst_r <= 1'b0;
    repeat (5) @(posedge clk);
    base_inits_t  = 0;
    base_inits_r  = 0;
    base_res_t    = 0;
    base_res_r    = 0;
    rst_t <= 1'b1;
    rst_r <= 1'b1;
    reserved_stretch();
    if (status_t.state != LS_DISCOVER || timeouts_t != 0)
      $fatal(1, "reserved kind 2: transmitter in %s, %0d timeouts", status_t.state.name(),
             timeouts_t);
    wait_up("reserved kind 2");
    expect_counts("reserved kind 2", 1, 1, 0, 0);
    repeat (300) @(posedge clk);

    // Reserved kind 3 through a retrain from the transmitter
    snapshot();
    base_retrains_t = retrains_t;
    sb_reserved_kind <= 2'd3;
    pulse_retrain(0);
    while (link_t.active) @(posedge clk);
    reserved_stretch();
    if (status_t.state != LS_RETRAIN || retrains_t - base_retrains_t != 1)
      $fatal(1, "reserved kind 3: transmitter in %s, %0d retrains", status_t.state.name(),
             retrains_t - base_retrains_t);
    wait_up("reserved kind 3");
    expect_counts("reserved kind 3", 0, 0, 1, 1);
    repeat (300) @(posedge clk);

    $display("events T: %0d up %0d retrain %0d timeout; R: %0d up %0d retrain %0d timeout",
             ups_t, retrains_t, timeouts_t, ups_r, retrains_r, timeouts_r);
    $display("TEST PASSED tb_trainb seed %0d", seed);
    $finish;
  end

endmodule
