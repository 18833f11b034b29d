// =============================================================================
// tb_train_fsm.sv : restarts, overflows, holds and attempt timeouts
// =============================================================================

module tb_train_fsm (
    input  logic clk,
    output logic done
);

  import mc_pkg::*;
  import mc_lane_pkg::*;

  localparam int Watchdog = 2000;
  localparam mc_seq_t OwnExp = 10'd77;
  localparam mc_seq_t PeerExp = 10'd300;

  // ===========================================================================
  // State machine alone, inputs driven directly
  // ===========================================================================

  logic            rst_n;
  mc_ctrl_t        ctrl;
  mc_train_round_t round;
  logic            round_clear;
  logic            align_err;
  logic            init_hold;
  mc_train_view_t  view;
  logic            go_active;
  mc_train_msg_t   msg;
  mc_link_state_e  link_state;
  mc_link_ctl_t    link;
  logic            retrain_evt;
  logic            timeout_evt;
  logic            link_up_evt;
  logic            link_down_evt;

  // Wired as in mc_link_phy and mc_link_phy_rx
  assign round_clear = round.round_restart;

  mc_train_fsm dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .round        (round),
      .round_clear  (round_clear),
      .clear_found  (1'b0),
      .retrain_cause(1'b0),
      .align_err    (align_err),
      .peer_train   (1'b1),
      .peer_width_ok(1'b1),
      .peer_exp_now (PeerExp),
      .tx_width_next(W_X8),
      .rx_width_next(W_X8),
      .exp_seq      (OwnExp),
      .rx_lanes     (8'hFF),
      .init_hold    (init_hold),
      .view         (view),
      .go_active    (go_active),
      .msg          (msg),
      .link_state   (link_state),
      .link         (link),
      .retrain_evt  (retrain_evt),
      .timeout_evt  (timeout_evt),
      .link_up_evt  (link_up_evt),
      .link_down_evt(link_down_evt)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int cycle;

  always @(posedge clk) begin
    if (!done) cycle++;
    if (cycle > Watchdog) $fatal(1, "tb_train_fsm: watchdog at %0d cycles", cycle);
  end

  // Inputs change on the falling edge and hold for one rising edge
  task automatic step();
    @(negedge clk);
    round            = '0;
    align_err        = 1'b0;
    ctrl.retrain_req = 1'b0;
  endtask

  task automatic expect_state(string name, mc_train_state_e want);
    if (view.state != want)
      $fatal(1, "tb_train_fsm %s: state %s, expected %s", name, view.state.name(), want.name());
  endtask

  // One cycle in Start with the pulse of section 6.3, then Active
  task automatic expect_activation(string name, logic init);
    expect_state(name, T_START);
    if (link.active || link.init != init || link.resume != !init)
      $fatal(1, "tb_train_fsm %s: active %0d init %0d resume %0d in Start", name, link.active,
             link.init, link.resume);
    if (!init && link.peer_exp != PeerExp)
      $fatal(1, "tb_train_fsm %s: peer_exp %0d, expected %0d", name, link.peer_exp, PeerExp);
    if (msg.kind != MSG_EXCHANGE || msg.req || msg.grant || !msg.ready)
      $fatal(1, "tb_train_fsm %s: Start word kind %s req %0d grant %0d ready %0d", name,
             msg.kind.name(), msg.req, msg.grant, msg.ready);
    step();
    expect_state(name, T_ACTIVE);
    if (!link.active || link.init || link.resume || !link_up_evt)
      $fatal(1, "tb_train_fsm %s: active %0d init %0d resume %0d link_up_evt %0d", name,
             link.active, link.init, link.resume, link_up_evt);
  endtask

  // Register retrain from Active, then Discover
  task automatic retrain(string name);
    ctrl.retrain_req = 1'b1;
    step();
    expect_state(name, T_RETRAIN);
    if (link.active || !retrain_evt) $fatal(1, "tb_train_fsm %s: retrain not entered", name);
    step();
    expect_state(name, T_DISC);
  endtask

  // An attempt from Wait PHY started with limit first, and second written
  // after write_at cycles. The attempt times out at first, and the one after
  // the hold in Down at second.
  task automatic attempt_write(string name, int first, int write_at, int second);
    int count;
    while (view.state == T_DOWN) step();
    ctrl.link_enable = 1'b0;
    step();
    expect_state(name, T_DOWN);
    ctrl.train_timeout = 24'(first);
    ctrl.link_enable   = 1'b1;
    step();
    expect_state(name, T_WAIT);

    count = 0;
    while (!(view.state == T_DOWN && timeout_evt)) begin
      if (count == write_at) ctrl.train_timeout = 24'(second);
      step();
      count++;
      if (count > first + second + 8)
        $fatal(1, "tb_train_fsm %s: no timeout in %0d cycles", name, count);
    end
    if (count < first || count > first + 2)
      $fatal(1, "tb_train_fsm %s: timeout after %0d cycles, started with %0d", name, count, first);

    while (view.state != T_WAIT) step();
    count = 0;
    while (!(view.state == T_DOWN && timeout_evt)) begin
      step();
      count++;
      if (count > second + 8)
        $fatal(1, "tb_train_fsm %s: no timeout in %0d cycles of the next attempt", name, count);
    end
    if (count < second || count > second + 2)
      $fatal(1, "tb_train_fsm %s: next attempt timed out after %0d cycles, written %0d", name,
             count, second);
  endtask

  // One active cycle, then Retrain with no request or lane cause present
  task automatic expect_overflow_retrain(string name);
    step();
    expect_state(name, T_RETRAIN);
    if (link.active || !retrain_evt || !link_down_evt)
      $fatal(1, "tb_train_fsm %s: active %0d retrain_evt %0d link_down_evt %0d", name, link.active,
             retrain_evt, link_down_evt);
    step();
    expect_state(name, T_DISC);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    done                = 1'b0;
    rst_n               = 1'b0;
    round               = '0;
    align_err           = 1'b0;
    init_hold           = 1'b0;
    ctrl                = '0;
    ctrl.link_enable    = 1'b1;
    ctrl.train_timeout  = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    step();
    expect_state("reset", T_WAIT);

    // Bring-up to Exchange with the own request held
    round.search_ok = 1'b1;
    step();
    expect_state("search", T_DISC);
    round.exch_enter = 1'b1;
    step();
    expect_state("enter", T_EXCH);
    if (msg.kind != MSG_EXCHANGE || !msg.req || msg.ready || msg.exp_seq != '0)
      $fatal(1, "tb_train_fsm enter: exchange word req %0d ready %0d exp %0d", msg.req, msg.ready,
             msg.exp_seq);

    // Grant and readiness arrive together with a lane loss restart. The
    // exchange completes, so the side goes active with link.init.
    round.take          = 1'b1;
    round.peer_grant    = 1'b1;
    round.peer_ready    = 1'b1;
    round.round_restart = 1'b1;
    step();
    expect_activation("restart with init", 1'b1);
    step();

    // Retrain. A word without request completes the exchange from Discover
    // in the cycle a lane loss restarts the round.
    retrain("retrain 1");
    round.take          = 1'b1;
    round.peer_ready    = 1'b1;
    round.round_restart = 1'b1;
    step();
    expect_activation("restart in Discover", 1'b0);
    step();

    // Retrain. A restart alone still clears the recorded peer word.
    retrain("retrain 2");
    round.exch_enter = 1'b1;
    step();
    expect_state("retrain 2 enter", T_EXCH);
    round.take = 1'b1;
    step();
    expect_state("peer word", T_EXCH);
    if (!msg.ready) $fatal(1, "tb_train_fsm peer word: ready clear after a word without request");
    round.round_restart = 1'b1;
    step();
    expect_state("restart alone", T_DISC);
    if (msg.ready) $fatal(1, "tb_train_fsm restart alone: peer word kept after the restart");

    // The peer's flit run completes the exchange in the cycle a training word
    // with seen clear restarts the round
    round.exch_enter = 1'b1;
    step();
    expect_state("retrain 2 enter again", T_EXCH);
    round.take = 1'b1;
    step();
    round.peer_run_full = 1'b1;
    round.round_restart = 1'b1;
    step();
    expect_activation("restart on a settled run", 1'b0);
    step();

    // Deskew overflow in the completing cycle. The lane receiver restarts the
    // round with it, as in mc_train_receive.
    retrain("retrain 3");
    round.exch_enter = 1'b1;
    step();
    expect_state("retrain 3 enter", T_EXCH);
    round.take          = 1'b1;
    round.peer_ready    = 1'b1;
    round.round_restart = 1'b1;
    align_err           = 1'b1;
    step();
    expect_activation("overflow at completion", 1'b0);
    expect_overflow_retrain("overflow at completion");

    // Deskew overflow in Start
    round.take       = 1'b1;
    round.peer_ready = 1'b1;
    step();
    expect_state("overflow in Start", T_START);
    align_err = 1'b1;
    expect_activation("overflow in Start", 1'b0);
    expect_overflow_retrain("overflow in Start");

    // A clean activation afterwards stays active
    round.take       = 1'b1;
    round.peer_ready = 1'b1;
    step();
    expect_activation("clean activation", 1'b0);
    repeat (4) begin
      step();
      expect_state("clean activation", T_ACTIVE);
      if (retrain_evt) $fatal(1, "tb_train_fsm clean activation: retrain without a cause");
    end


    // A receive buffer sweep never holds a resume
    init_hold = 1'b1;
    retrain("retrain 4");
    round.exch_enter = 1'b1;
    step();
    expect_state("retrain 4 enter", T_EXCH);
    round.take       = 1'b1;
    round.peer_ready = 1'b1;
    step();
    expect_activation("resume during a sweep", 1'b0);
    step();

    // An initialization owed to a peer request waits in Exchange for the
    // sweep, while its exchange words already report ready
    retrain("retrain 5");
    round.exch_enter = 1'b1;
    step();
    round.take     = 1'b1;
    round.peer_req = 1'b1;
    step();
    expect_state("peer request", T_EXCH);
    round.take       = 1'b1;
    round.peer_ready = 1'b1;
    step();
    repeat (6) begin
      expect_state("initialization held", T_EXCH);
      if (link.init || go_active || !msg.ready || msg.grant)
        $fatal(1, "tb_train_fsm initialization held: init %0d go_active %0d ready %0d grant %0d",
               link.init, go_active, msg.ready, msg.grant);
      step();
    end
    init_hold = 1'b0;
    step();
    expect_activation("initialization after the sweep", 1'b1);
    step();

    // TRAIN_TIMEOUT written in a running attempt, below its count and above
    // its expiry
    attempt_write("timeout lowered", 40, 20, 10);
    attempt_write("timeout raised", 20, 10, 60);

    step();
    $display("tb_train_fsm: restarts, overflows, holds and attempt timeouts passed in %0d cycles",
             cycle);
    done = 1'b1;
  end

endmodule
