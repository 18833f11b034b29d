// =============================================================================
// fv_txcred.sv : transmit credit properties with a reference model
// =============================================================================

module fv_txcred
  import mc_pkg::*;
#(
    parameter bit HonestPeer = 1'b1,
    parameter bit StableCtrl = 1'b1,
    parameter bit CheckFloor = 1'b1,
    localparam mc_cfg_t CFG = CFG_FORMAL,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned CB = CFG.cred_bits
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  mc_link_ctl_t         link,
    input  mc_ctrl_t             ctrl,
    input  mc_ret_t              ret,
    input  logic         [N-1:0] take_one,
    input  logic         [N-1:0] take_two,
    input  logic         [N-1:0] busy,
    input  logic                 rel_issue,
    output logic         [N-1:0] ge1,
    output logic         [N-1:0] ge2,
    output logic                 rel_valid,
    output mc_chan_t             rel_chan,
    output logic         [N-1:0] rel_onehot,
    output logic         [  4:0] rel_m1
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned ChanIdxW = $clog2(N);
  localparam int unsigned Updates = 2;
  localparam int unsigned WideW = CB + 2;

  typedef logic [CB-1:0] cred_t;
  typedef logic [WideW-1:0] wide_t;

  localparam cred_t StepMax = cred_t'((1 << (CB - 1)) - 1);
  localparam cred_t HalfRange = cred_t'(1 << (CB - 1));
  localparam cred_t FloorMax = '1;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [N-1:0][CB-1:0] limit;
  logic [N-1:0][CB-1:0] used;
  logic [N-1:0][CB-1:0] avail;
  logic [N-1:0][CB-1:0] pending;

  fv_txcred_core u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .link      (link),
      .ctrl      (ctrl),
      .ret       (ret),
      .take_one  (take_one),
      .take_two  (take_two),
      .busy      (busy),
      .rel_issue (rel_issue),
      .ge1       (ge1),
      .ge2       (ge2),
      .rel_valid (rel_valid),
      .rel_chan  (rel_chan),
      .rel_onehot(rel_onehot),
      .rel_m1    (rel_m1),
      .limit     (limit),
      .used      (used),
      .avail     (avail),
      .pending   (pending)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  cred_t                     model_limit     [N];
  cred_t                     model_used      [N];
  cred_t                     model_limit_last[N];

  cred_t                     limit_next      [N];
  cred_t                     used_next       [N];
  logic  [       N-1:0]      accepted;
  logic  [       N-1:0][1:0] named;
  logic                      peer_ok;
  cred_t                     step;
  cred_t                     update_value;
  logic  [ChanIdxW-1:0]      update_chan;
  cred_t                     spend           [N];

  // Acceptance window, second update against the first one's result.
  // An honest peer names a limit at most StepMax ahead of the credit
  // consumed, or at most StepMax behind the limit accepted so far.
  always_comb begin
    for (int c = 0; c < N; c++) begin
      limit_next[c] = model_limit[c];
      accepted[c]   = 1'b0;
      named[c]      = '0;
    end
    peer_ok      = 1'b1;
    step         = '0;
    update_value = '0;
    update_chan  = '0;
    for (int k = 0; k < Updates; k++) begin
      if (ret.valid && ret.cred_valid[k] && (int'(ret.cred[k].chan) < N)) begin
        update_chan        = ChanIdxW'(ret.cred[k].chan);
        update_value       = cred_t'(ret.cred[k].limit);
        step               = update_value - limit_next[update_chan];
        named[update_chan] = named[update_chan] + 2'd1;
        if ((update_value - model_used[update_chan] > StepMax) &&
            (limit_next[update_chan] - update_value > StepMax))
          peer_ok = 1'b0;
        if ((step >= cred_t'(1)) && (step <= StepMax)) begin
          limit_next[update_chan] = update_value;
          accepted[update_chan]   = 1'b1;
        end
      end
    end
  end

  // Consumption by grant and release
  always_comb begin
    for (int c = 0; c < N; c++) begin
      spend[c] = '0;
      if (take_one[c]) spend[c] = spend[c] + cred_t'(1);
      if (take_two[c]) spend[c] = spend[c] + cred_t'(2);
      if (rel_issue && (int'(rel_chan) == c)) spend[c] = spend[c] + cred_t'(rel_m1) + cred_t'(1);
      used_next[c] = model_used[c] + spend[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        model_limit[c]      <= '0;
        model_used[c]       <= '0;
        model_limit_last[c] <= '0;
      end
    end else if (link.init) begin
      for (int c = 0; c < N; c++) begin
        model_limit[c]      <= '0;
        model_used[c]       <= '0;
        model_limit_last[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N; c++) begin
        model_limit[c]      <= limit_next[c];
        model_used[c]       <= used_next[c];
        model_limit_last[c] <= model_limit[c];
      end
    end
  end

  // ===========================================================================
  // Derived checks
  // ===========================================================================

  // Credit seen by the picker lags an accepted update by one cycle
  cred_t         model_visible[N];
  cred_t         model_credit [N];
  cred_t         floor_cap;
  logic  [N-1:0] credit_ok;
  logic  [N-1:0] visible_ok;
  logic  [N-1:0] half_ok;
  logic  [N-1:0] ge_ok;
  logic          pick_ok;
  logic          release_ok;
  logic          amount_ok;
  logic          surplus_ok;
  wide_t         amount;
  wide_t         surplus_need;

  // The unit applies a new floor from the cycle after it is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) floor_cap <= FloorMax;
    else if (ctrl.release_floor > 12'(FloorMax)) floor_cap <= FloorMax;
    else floor_cap <= cred_t'(ctrl.release_floor);
  end

  always_comb begin
    for (int c = 0; c < N; c++) begin
      model_visible[c] = model_limit_last[c] - model_used[c];
      model_credit[c] = model_limit[c] - model_used[c];
      credit_ok[c] = (avail[c] + pending[c] == model_credit[c]) && (used[c] == model_used[c]);
      visible_ok[c] = avail[c] == model_visible[c];
      half_ok[c] = model_credit[c] <= HalfRange;
      ge_ok[c]         = (ge1[c] == (model_visible[c] >= cred_t'(1))) &&
          (ge2[c] == (model_visible[c] >= cred_t'(2)));
    end
  end

  // Picker contract, at most one consuming channel per cycle
  logic [N-1:0] takes;

  assign takes = take_one | take_two;
  assign pick_ok = ((take_one & take_two) == '0) && ((take_one & ~ge1) == '0) &&
      ((take_two & ~ge2) == '0) && ((takes & (takes - N'(1))) == '0) &&
      (!rel_issue || (rel_valid && ((take_one | take_two) == '0)));

  // Release offer
  assign amount = wide_t'(rel_m1) + wide_t'(1);
  assign surplus_need = wide_t'(floor_cap) + amount;

  always_comb begin
    release_ok = 1'b1;
    amount_ok  = 1'b1;
    surplus_ok = 1'b1;
    if (rel_valid) begin
      if (int'(rel_chan) >= N) release_ok = 1'b0;
      else begin
        if (rel_onehot != N'(1) << rel_chan[ChanIdxW-1:0]) release_ok = 1'b0;
        if (!link.active || busy[rel_chan[ChanIdxW-1:0]]) release_ok = 1'b0;
        if (wide_t'(model_visible[rel_chan[ChanIdxW-1:0]]) < amount) amount_ok = 1'b0;
        if (wide_t'(model_visible[rel_chan[ChanIdxW-1:0]]) < surplus_need) surplus_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL

  // ===========================================================================
  // Solver form: immediate checks on the current state
  // ===========================================================================

  logic                     started = 1'b0;
  logic                     past_init;
  logic     [N-1:0]         past_accepted;
  logic     [N-1:0][   1:0] past_named;
  logic     [N-1:0][CB-1:0] past_limit;
  mc_ctrl_t                 past_ctrl;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) past_ctrl <= ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_init     <= 1'b1;
      past_accepted <= '0;
      past_named    <= '0;
      past_limit    <= '0;
    end else begin
      past_init     <= link.init;
      past_accepted <= accepted;
      past_named    <= named;
      past_limit    <= limit;
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (StableCtrl && started) assume (ctrl == past_ctrl);
    if (rst_n) begin
      assume (pick_ok);
      if (HonestPeer) assume (peer_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < N; c++) begin
        assert (credit_ok[c]);
        assert (limit[c] == model_limit[c]);
        assert (visible_ok[c]);
        assert (ge_ok[c]);
        if (!past_init) assert (cred_t'(limit[c] - past_limit[c]) <= StepMax * past_named[c]);
        if (!past_accepted[c] && !past_init)
          assert ((limit[c] == past_limit[c]) && (pending[c] == '0));
        if (HonestPeer) assert (half_ok[c] && (model_visible[c] <= model_credit[c]));
      end
      assert (release_ok);
      if (HonestPeer) assert (amount_ok);
      if (CheckFloor) assert (surplus_ok);
    end
  end

`else

  // ===========================================================================
  // Simulation form: concurrent assertions
  // ===========================================================================

  assume property (@(posedge clk) disable iff (!rst_n) pick_ok);

  if (StableCtrl) begin : g_ctrl
    assume property (@(posedge clk) disable iff (!rst_n) $stable(ctrl));
  end

  if (HonestPeer) begin : g_peer
    assume property (@(posedge clk) disable iff (!rst_n) peer_ok);
  end

  for (genvar c = 0; c < N; c++) begin : g_chan
    assert property (@(posedge clk) disable iff (!rst_n) credit_ok[c]);

    assert property (@(posedge clk) disable iff (!rst_n) limit[c] == model_limit[c]);

    assert property (@(posedge clk) disable iff (!rst_n) visible_ok[c] && ge_ok[c]);

    // verilog_format: off
    assert property (@(posedge clk) disable iff (!rst_n)
        !link.init |=> cred_t'(limit[c] - $past(limit[c])) <= StepMax * $past(named[c]));

    assert property (@(posedge clk) disable iff (!rst_n)
        !accepted[c] && !link.init |=> $stable(limit[c]) && (pending[c] == '0));
    // verilog_format: on

    if (HonestPeer) begin : g_half
      assert property (@(posedge clk) disable iff (!rst_n)
          half_ok[c] && (model_visible[c] <= model_credit[c]));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> release_ok);

  if (HonestPeer) begin : g_amount
    assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> amount_ok);
  end

  if (CheckFloor) begin : g_floor
    assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> surplus_ok);
  end

`endif

endmodule
