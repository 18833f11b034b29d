// =============================================================================
// tb_txcred.sv : random run of the transmit credit proof harness
// =============================================================================

module tb_txcred;
  import mc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam mc_cfg_t CFG = CFG_FORMAL;
  localparam int N = CFG.channels;
  localparam int Modulus = 1 << CFG.cred_bits;
  localparam int StepMax = (1 << (CFG.cred_bits - 1)) - 1;
  localparam int Cycles = 40000;
  localparam int InitEvery = 3000;
  localparam int CoverMin = 100;
  localparam int WatchdogCycles = 100_000;

  localparam mc_cfg_t FullCfg = CFG_A;
  localparam int FullN = FullCfg.channels;
  localparam int OffIdle = 400;
  localparam int OffFloor = 16;
  localparam int OffRaise = 90;
  localparam int FloorMin = 2;
  localparam int LowIdle = 16;
  localparam int LowFirst = 40;
  localparam int LowRaise = 9;

  // ===========================================================================
  // Harnesses
  // ===========================================================================

  // Both harnesses see a peer that follows the credit rules. The second one
  // also sees release settings rewritten under traffic. A peer that breaks the
  // rules trips the assertions of mc_txcred itself, so it is left to the proof.

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  int                   seed;

  mc_link_ctl_t         link;
  mc_ctrl_t             honest_ctrl;
  mc_ctrl_t             write_ctrl;
  mc_ret_t              honest_ret;
  mc_ret_t              write_ret;

  logic         [N-1:0] honest_take_one;
  logic         [N-1:0] honest_take_two;
  logic         [N-1:0] honest_busy;
  logic                 honest_rel_issue;
  logic         [N-1:0] honest_ge1;
  logic         [N-1:0] honest_ge2;
  logic                 honest_rel_valid;
  mc_chan_t             honest_rel_chan;
  logic         [N-1:0] honest_rel_onehot;
  logic         [  4:0] honest_rel_m1;

  logic         [N-1:0] write_take_one;
  logic         [N-1:0] write_take_two;
  logic         [N-1:0] write_busy;
  logic                 write_rel_issue;
  logic         [N-1:0] write_ge1;
  logic         [N-1:0] write_ge2;
  logic                 write_rel_valid;
  mc_chan_t             write_rel_chan;
  logic         [N-1:0] write_rel_onehot;
  logic         [  4:0] write_rel_m1;

  // Unit alone at full size, for the RELEASE_IDLE write to zero
  mc_link_ctl_t             full_link;
  mc_ctrl_t                 full_ctrl;
  mc_ret_t                  full_ret;
  logic         [FullN-1:0] full_ge1;
  logic         [FullN-1:0] full_ge2;
  logic                     full_rel_issue;
  logic                     full_rel_valid;
  mc_chan_t                 full_rel_chan;
  logic         [FullN-1:0] full_rel_onehot;
  logic         [      4:0] full_rel_m1;

  always #5 clk = ~clk;

  // Cycle watchdog, far above the length of a passing run
  int watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_count > WatchdogCycles) $fatal(1, "watchdog: no finish in %0d cycles", WatchdogCycles);
  end

  fv_txcred #(
      .HonestPeer(1'b1),
      .StableCtrl(1'b1),
      .CheckFloor(1'b1)
  ) u_honest (
      .clk       (clk),
      .rst_n     (rst_n),
      .link      (link),
      .ctrl      (honest_ctrl),
      .ret       (honest_ret),
      .take_one  (honest_take_one),
      .take_two  (honest_take_two),
      .busy      (honest_busy),
      .rel_issue (honest_rel_issue),
      .ge1       (honest_ge1),
      .ge2       (honest_ge2),
      .rel_valid (honest_rel_valid),
      .rel_chan  (honest_rel_chan),
      .rel_onehot(honest_rel_onehot),
      .rel_m1    (honest_rel_m1)
  );

  fv_txcred #(
      .HonestPeer(1'b1),
      .StableCtrl(1'b0),
      .CheckFloor(1'b0)
  ) u_write (
      .clk       (clk),
      .rst_n     (rst_n),
      .link      (link),
      .ctrl      (write_ctrl),
      .ret       (write_ret),
      .take_one  (write_take_one),
      .take_two  (write_take_two),
      .busy      (write_busy),
      .rel_issue (write_rel_issue),
      .ge1       (write_ge1),
      .ge2       (write_ge2),
      .rel_valid (write_rel_valid),
      .rel_chan  (write_rel_chan),
      .rel_onehot(write_rel_onehot),
      .rel_m1    (write_rel_m1)
  );

  mc_txcred #(
      .CFG(FullCfg)
  ) u_full (
      .clk       (clk),
      .rst_n     (rst_n),
      .link      (full_link),
      .ctrl      (full_ctrl),
      .ret       (full_ret),
      .take_one  ('0),
      .take_two  ('0),
      .busy      ('0),
      .rel_issue (full_rel_issue),
      .ge1       (full_ge1),
      .ge2       (full_ge2),
      .rel_valid (full_rel_valid),
      .rel_chan  (full_rel_chan),
      .rel_onehot(full_rel_onehot),
      .rel_m1    (full_rel_m1)
  );

  // ===========================================================================
  // Honest peer
  // ===========================================================================

  // Counts are kept unwrapped. The peer limit stays within StepMax of the
  // credit consumed, and every header carries a limit the peer held at most
  // StepMax credits ago.

  int peer_limit[2][N];
  int consumed  [2][N];

  function automatic mc_cred_upd_t peer_update(input int side);
    mc_cred_upd_t update;
    int           chan;
    int           value;
    chan  = $urandom_range(N - 1);
    value = peer_limit[side][chan] - int'($urandom_range(StepMax));
    if ($urandom_range(3) == 0) value = peer_limit[side][chan];
    if (value < 0) value = 0;
    update.chan  = mc_chan_t'(chan);
    update.limit = mc_limit_t'(value);
    if ($urandom_range(15) == 0) update.chan = mc_chan_t'(N + $urandom_range(200));
    return update;
  endfunction

  // Credit an idle channel keeps, never below one beat
  function automatic int floor_kept(input int release_floor);
    return (release_floor < FloorMin) ? FloorMin : release_floor;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int accepted_count;
  int release_count;
  int take_count;
  int write_release_count;

  // Events that meet on one channel in one cycle
  logic [N-1:0] last_take;
  int           cover_back_to_back;
  int           cover_accept_take;
  int           cover_pending_take;
  int           cover_pending_release;
  int           cover_wrap;

  // Takes follow ge1 and ge2, on at most one channel a cycle as the scheduler
  // grants. The release offer falls combinationally when its channel turns
  // busy, so it is sampled after the busy bits settle.
  task automatic drive_takes(input logic [N-1:0] ge1, input logic [N-1:0] ge2, input int busy_pct,
                             output logic [N-1:0] take_one, output logic [N-1:0] take_two,
                             output logic [N-1:0] busy);
    int chan;
    take_one = '0;
    take_two = '0;
    for (int c = 0; c < N; c++) busy[c] = $urandom_range(99) < busy_pct;
    chan = $urandom_range(N - 1);
    if (ge2[chan] && ($urandom_range(3) == 0)) take_two[chan] = 1'b1;
    else if (ge1[chan] && ($urandom_range(1) == 0)) take_one[chan] = 1'b1;
  endtask

  task automatic drive_idle();
    link             = '0;
    honest_ret       = '0;
    write_ret        = '0;
    honest_take_one  = '0;
    honest_take_two  = '0;
    honest_busy      = '0;
    honest_rel_issue = 1'b0;
    write_take_one   = '0;
    write_take_two   = '0;
    write_busy       = '0;
    write_rel_issue  = 1'b0;
  endtask

  task automatic drive_cycle(input int cycle);
    int busy_pct;
    busy_pct = ((cycle / 500) % 2 == 0) ? 40 : 2;

    link.active = ($urandom_range(49) != 0);
    link.init = (cycle % InitEvery) == InitEvery - 1;

    // Peer moves ahead while it stays inside the rule
    for (int side = 0; side < 2; side++) begin
      for (int c = 0; c < N; c++) begin
        if ($urandom_range(3) == 0) begin
          int room;
          room = consumed[side][c] + StepMax - peer_limit[side][c];
          if (room > 0) peer_limit[side][c] += $urandom_range(room);
        end
      end
    end

    honest_ret.valid      = $urandom_range(3) != 0;
    honest_ret.cred_valid = 2'($urandom);
    honest_ret.cred[0]    = peer_update(0);
    honest_ret.cred[1]    = peer_update(0);

    write_ret.valid       = $urandom_range(3) != 0;
    write_ret.cred_valid  = 2'($urandom);
    write_ret.cred[0]     = peer_update(1);
    write_ret.cred[1]     = peer_update(1);

    if ($urandom_range(999) == 0) begin
      write_ctrl.release_idle  = 16'($urandom_range(6));
      write_ctrl.release_floor = 12'($urandom_range(Modulus));
    end

    honest_rel_issue = 1'b0;
    write_rel_issue  = 1'b0;
    drive_takes(honest_ge1, honest_ge2, busy_pct, honest_take_one, honest_take_two, honest_busy);
    drive_takes(write_ge1, write_ge2, busy_pct, write_take_one, write_take_two, write_busy);

    #1;
    if (honest_rel_valid && ($urandom_range(1) == 0)) begin
      honest_take_one  = '0;
      honest_take_two  = '0;
      honest_rel_issue = 1'b1;
    end
    if (write_rel_valid && ($urandom_range(1) == 0)) begin
      write_take_one  = '0;
      write_take_two  = '0;
      write_rel_issue = 1'b1;
    end
  endtask

  // Consumption seen by the peer, and event counts
  always @(posedge clk) begin
    last_take <= rst_n && !link.init ? honest_take_one | honest_take_two : '0;
    if (rst_n) begin
      if (link.init) begin
        for (int side = 0; side < 2; side++) begin
          for (int c = 0; c < N; c++) begin
            peer_limit[side][c] = 0;
            consumed[side][c]   = 0;
          end
        end
      end else begin
        for (int c = 0; c < N; c++) begin
          if (honest_take_one[c]) consumed[0][c] += 1;
          if (honest_take_two[c]) consumed[0][c] += 2;
          if (write_take_one[c]) consumed[1][c] += 1;
          if (write_take_two[c]) consumed[1][c] += 2;
          if (u_honest.accepted[c]) accepted_count++;
        end
        if (honest_rel_issue) begin
          if (int'(u_honest.model_visible[int'(honest_rel_chan)]) - int'(honest_rel_m1) - 1 <
              floor_kept(int'(honest_ctrl.release_floor)))
            $fatal(1, "release of %0d leaves channel %0d below the floor of %0d (A=%0d)",
                   int'(honest_rel_m1) + 1, honest_rel_chan,
                   floor_kept(int'(honest_ctrl.release_floor)),
                   u_honest.model_visible[int'(honest_rel_chan)]);
          consumed[0][int'(honest_rel_chan)] += int'(honest_rel_m1) + 1;
          release_count++;
        end
        if (write_rel_issue) begin
          consumed[1][int'(write_rel_chan)] += int'(write_rel_m1) + 1;
          write_release_count++;
        end
        take_count += $countones(honest_take_one | honest_take_two);
        for (int c = 0; c < N; c++) begin
          if (honest_take_one[c] || honest_take_two[c]) begin
            if (last_take[c]) cover_back_to_back++;
            if (u_honest.accepted[c]) cover_accept_take++;
            if (u_honest.pending[c] != '0) cover_pending_take++;
          end
          if (u_honest.accepted[c] && (u_honest.limit_next[c] < u_honest.model_limit[c]))
            cover_wrap++;
        end
        if (honest_rel_issue && (u_honest.pending[int'(honest_rel_chan)] != '0))
          cover_pending_release++;
      end
    end
  end

  // ===========================================================================
  // Release timer written while it runs
  // ===========================================================================

  // The write harness starts an epoch of first cycles at link.init, and second
  // is written after write_at cycles. Channel 0 holds credit above the floor
  // and stays idle, so it is offered once its age reaches 2, at the end of an
  // epoch of first cycles and one of second cycles, plus one scan of N
  // channels and the latch.
  task automatic release_write(string name, int first, int write_at, int second);
    int count;
    @(negedge clk);
    drive_idle();
    link.active              = 1'b1;
    link.init                = 1'b1;
    write_ctrl.release_idle  = 16'(first);
    write_ctrl.release_floor = 12'd1;

    @(negedge clk);
    link.init               = 1'b0;
    write_ret.valid         = 1'b1;
    write_ret.cred_valid    = 2'b01;
    write_ret.cred[0].chan  = '0;
    write_ret.cred[0].limit = mc_limit_t'(StepMax);
    count                   = 1;

    while (!write_rel_valid) begin
      @(negedge clk);
      write_ret = '0;
      count++;
      if (count == write_at) write_ctrl.release_idle = 16'(second);
      if (count > first + second + N + 2)
        $fatal(1, "%s: no release offer in %0d cycles", name, count);
    end
    if (count < first + second)
      $fatal(1, "%s: release offered after %0d cycles, epochs of %0d and %0d", name, count, first,
             second);
    if (write_rel_chan != '0) $fatal(1, "%s: release offered on channel %0d", name, write_rel_chan);
    $display("tb_txcred: %s, offered after %0d cycles", name, count);
  endtask

  // ===========================================================================
  // Release turned off at full size
  // ===========================================================================

  // Every offer is granted at once, as the scheduler does with queue room.
  // Returns the credits released on any channel over the given cycles.
  task automatic full_run(input int cycles, input int chan, output int credits);
    credits = 0;
    repeat (cycles) begin
      @(negedge clk);
      full_ret       = '0;
      full_rel_issue = 1'b0;
      #1;
      if (full_rel_valid) begin
        full_rel_issue = 1'b1;
        credits += int'(full_rel_m1) + 1;
        if (int'(full_rel_chan) != chan)
          $fatal(1, "release offered on channel %0d, credit is on %0d", full_rel_chan, chan);
      end
    end
    @(negedge clk);
    full_rel_issue = 1'b0;
  endtask

  // Link-up of the full-size instance with the given release settings
  task automatic full_link_up(input int release_idle, input int release_floor);
    @(negedge clk);
    full_ctrl.release_idle  = 16'(release_idle);
    full_ctrl.release_floor = 12'(release_floor);
    full_link.active        = 1'b1;
    full_link.init          = 1'b1;
    @(negedge clk);
    full_link.init = 1'b0;
  endtask

  // Peer limit of one channel, taken at the next full_run cycle
  function automatic void full_limit(input int chan, input int limit);
    full_ret.valid         = 1'b1;
    full_ret.cred_valid    = 2'b01;
    full_ret.cred[0].chan  = mc_chan_t'(chan);
    full_ret.cred[0].limit = mc_limit_t'(limit);
  endfunction

  // RELEASE_IDLE is OffIdle at link-up and written 0 after three epochs of
  // an idle channel, whose age has reached 2. Once the running epoch has
  // ended the peer raises the limit by OffRaise, and nothing may be released.
  // Writing OffIdle again must return the surplus above OffFloor within two
  // epochs and a scan.
  task automatic release_off();
    int chan;
    int credits;
    chan = $urandom_range(FullN - 1);

    full_link_up(OffIdle, OffFloor);
    full_run(3 * OffIdle, chan, credits);
    if (credits != 0) $fatal(1, "release off: %0d credits released without credit", credits);
    full_ctrl.release_idle = '0;
    full_run(2 * OffIdle, chan, credits);

    full_limit(chan, OffRaise);
    full_run(2 * OffIdle + FullN + 8, chan, credits);
    if (full_ge1[chan] !== 1'b1) $fatal(1, "release off: raise of channel %0d not accepted", chan);
    if (credits != 0)
      $fatal(1, "release off: release records for %0d credits on channel %0d after RELEASE_IDLE 0",
             credits, chan);
    $display("tb_txcred: release off, no release on channel %0d", chan);

    full_ctrl.release_idle = 16'(OffIdle);
    full_run(2 * OffIdle + FullN + 8, chan, credits);
    if (credits != OffRaise - floor_kept(OffFloor))
      $fatal(1, "release off: %0d credits released after the rewrite, expected %0d", credits,
             OffRaise - floor_kept(OffFloor));
    $display("tb_txcred: release on again, %0d credits released", credits);
  endtask

  // ===========================================================================
  // Release floor written below one beat
  // ===========================================================================

  // RELEASE_FLOOR is 0 at link-up and one idle channel gets LowFirst credits,
  // more than one release record carries. After the release the floor is
  // written 1 and the peer adds LowRaise. Each time exactly FloorMin credits
  // must stay, so the released count is the surplus above FloorMin.
  task automatic release_low_floor();
    int chan;
    int credits;
    chan = $urandom_range(FullN - 1);

    full_link_up(LowIdle, 0);
    full_limit(chan, LowFirst);
    full_run(3 * LowIdle + FullN + 8, chan, credits);
    if (credits != LowFirst - floor_kept(0))
      $fatal(1, "floor 0: %0d credits released on channel %0d, expected %0d", credits, chan,
             LowFirst - floor_kept(0));
    if (full_ge2[chan] !== 1'b1)
      $fatal(1, "floor 0: channel %0d left without a beat of credit", chan);
    $display("tb_txcred: floor 0, %0d of %0d credits released on channel %0d", credits, LowFirst,
             chan);

    full_ctrl.release_floor = 12'd1;
    full_limit(chan, LowFirst + LowRaise);
    full_run(3 * LowIdle + FullN + 8, chan, credits);
    if (credits != LowRaise + floor_kept(0) - floor_kept(1))
      $fatal(1, "floor 1: %0d credits released on channel %0d, expected %0d", credits, chan,
             LowRaise + floor_kept(0) - floor_kept(1));
    if (full_ge2[chan] !== 1'b1)
      $fatal(1, "floor 1: channel %0d left without a beat of credit", chan);
    $display("tb_txcred: floor 1, %0d of %0d credits released on channel %0d", credits, LowRaise,
             chan);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int side = 0; side < 2; side++) begin
      for (int c = 0; c < N; c++) begin
        peer_limit[side][c] = 0;
        consumed[side][c]   = 0;
      end
    end
    accepted_count            = 0;
    release_count             = 0;
    take_count                = 0;
    write_release_count       = 0;
    cover_back_to_back        = 0;
    cover_accept_take         = 0;
    cover_pending_take        = 0;
    cover_pending_release     = 0;
    cover_wrap                = 0;

    honest_ctrl               = '0;
    honest_ctrl.release_idle  = 16'(2 + $urandom_range(5));
    honest_ctrl.release_floor = 12'($urandom_range(3));
    write_ctrl                = '0;
    write_ctrl.release_idle   = 16'd3;
    write_ctrl.release_floor  = 12'd1;
    full_link                 = '0;
    full_ctrl                 = '0;
    full_ret                  = '0;
    full_rel_issue            = 1'b0;

    drive_idle();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive_cycle(cycle);
    end
    @(negedge clk);
    drive_idle();
    repeat (4) @(posedge clk);

    // RELEASE_IDLE written below the epoch count and above its end
    release_write("release idle lowered", 60, 30, 8);
    release_write("release idle raised", 8, 4, 60);
    release_off();
    release_low_floor();
    @(negedge clk);
    drive_idle();
    repeat (4) @(posedge clk);

    $display("tb_txcred: accepted %0d, taken %0d, released %0d (with writes %0d)", accepted_count,
             take_count, release_count, write_release_count);
    if (accepted_count < 1000) $fatal(1, "too few accepted updates: %0d", accepted_count);
    if (take_count < 1000) $fatal(1, "too few credits taken: %0d", take_count);
    if (release_count < 20) $fatal(1, "too few releases: %0d", release_count);
    if (write_release_count < 20) $fatal(1, "too few releases with writes");
    $display("tb_txcred: back to back %0d, update with take %0d, pending with take %0d",
             cover_back_to_back, cover_accept_take, cover_pending_take);
    $display("tb_txcred: pending with release %0d, limit wraps %0d", cover_pending_release,
             cover_wrap);
    if (cover_back_to_back < CoverMin) $fatal(1, "too few back-to-back takes of one channel");
    if (cover_accept_take < CoverMin) $fatal(1, "too few accepted updates with a take");
    if (cover_pending_take < CoverMin) $fatal(1, "too few pending increases with a take");
    if (cover_pending_release < CoverMin / 10) $fatal(1, "too few pending increases with a release");
    if (cover_wrap < CoverMin) $fatal(1, "too few limits wrapping past 15");
    $display("TEST PASSED");
    $finish;
  end

endmodule
