// =============================================================================
// mc_txcred.sv : transmit credit counters and eligibility
// =============================================================================

module mc_txcred
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type ret_t = mc_ret_t,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned CB = CFG.cred_bits
) (
    input  logic                 clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the credit fields of ret and the release settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_link_ctl_t         link,
    input  mc_ctrl_t             ctrl,
    input  ret_t                 ret,
    /* verilator lint_on UNUSEDSIGNAL */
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
  // Widths
  // ===========================================================================

  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned RelMax = 31;
  localparam int unsigned AgeIdle = 2;
  localparam int unsigned Updates = 2;
  localparam int unsigned FloorMin = 2;

  localparam logic [CB-1:0] StepMax = CB'((1 << (CB - 1)) - 1);
  localparam logic [CB-1:0] HalfRange = CB'(1 << (CB - 1));

  typedef logic [CB-1:0] cred_t;
  typedef logic [ChanIdxW-1:0] idx_t;

  // ===========================================================================
  // State
  // ===========================================================================

  cred_t               limit_q        [N];
  cred_t               used_q         [N];
  cred_t               avail_q        [N];
  logic  [        1:0] age_q          [N];

  logic  [Updates-1:0] incr_valid_q;
  idx_t  [Updates-1:0] incr_chan_q;
  cred_t [Updates-1:0] incr_step_q;

  logic                spend_valid_q;
  idx_t                spend_chan_q;
  cred_t               spend_amount_q;

  logic  [       15:0] epoch_q;
  logic  [       15:0] epoch_limit;
  logic                epoch_start;
  logic                tick;
  logic                release_on;

  logic                cand_valid_q;
  idx_t                cand_chan_q;
  logic  [      N-1:0] cand_onehot_q;
  logic  [        4:0] cand_m1_q;
  idx_t                scan_q;

  // ===========================================================================
  // Limit acceptance, two updates per cycle
  // ===========================================================================

  // The second update is compared with the limit the first one leaves, so a
  // pair for one channel never counts the same credit twice. Both of its
  // possible steps are formed at once, and the first result only selects.

  logic  [Updates-1:0] upd_valid;
  idx_t  [Updates-1:0] upd_chan;
  cred_t [Updates-1:0] upd_limit;
  cred_t [Updates-1:0] upd_step;
  logic  [Updates-1:0] upd_ok;
  cred_t               step_stored;
  cred_t               step_chained;
  logic                stored_ok;
  logic                chained_ok;
  logic                same_chan;
  logic                chain;

  function automatic logic in_window(cred_t step);
    return (step != '0) && (step <= StepMax);
  endfunction

  always_comb begin
    for (int k = 0; k < Updates; k++) begin
      upd_valid[k] = ret.valid && ret.cred_valid[k] && (int'(ret.cred[k].chan) < N);
      upd_chan[k]  = idx_t'(ret.cred[k].chan);
      upd_limit[k] = cred_t'(ret.cred[k].limit);
    end
    same_chan    = upd_chan[1] == upd_chan[0];

    upd_step[0]  = upd_limit[0] - limit_q[upd_chan[0]];
    upd_ok[0]    = upd_valid[0] && in_window(upd_step[0]);

    step_stored  = upd_limit[1] - limit_q[upd_chan[1]];
    step_chained = upd_limit[1] - upd_limit[0];
    stored_ok    = in_window(step_stored);
    chained_ok   = in_window(step_chained);
    chain        = same_chan && upd_ok[0];
    upd_step[1]  = chain ? step_chained : step_stored;
    upd_ok[1]    = upd_valid[1] && (chain ? chained_ok : stored_ok);
  end

  // Pending increases, merged when both name one channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_valid_q <= '0;
      incr_chan_q  <= '0;
      incr_step_q  <= '0;
    end else if (link.init) begin
      incr_valid_q <= '0;
    end else if (same_chan) begin
      incr_valid_q <= {1'b0, |upd_ok};
      incr_chan_q <= upd_chan;
      incr_step_q <= {upd_step[1], (upd_ok[0] ? upd_step[0] : '0) + (upd_ok[1] ? upd_step[1] : '0)};
    end else begin
      incr_valid_q <= upd_ok;
      incr_chan_q  <= upd_chan;
      incr_step_q  <= upd_step;
    end
  end

  // Limits are written by channel, the second update last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) limit_q[c] <= '0;
    end else if (link.init) begin
      for (int c = 0; c < N; c++) limit_q[c] <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (upd_ok[1] && (upd_chan[1] == idx_t'(c))) limit_q[c] <= upd_limit[1];
        else if (upd_ok[0] && (upd_chan[0] == idx_t'(c))) limit_q[c] <= upd_limit[0];
      end
    end
  end

  // ===========================================================================
  // Available credit
  // ===========================================================================

  // A gates the pick, so every channel keeps its own register and takes its
  // grant from the one-hot inputs. A pending increase is added once, from a
  // registered channel number, ahead of the grant.

  cred_t [Updates-1:0] incr_sum;
  cred_t [      N-1:0] avail_base;
  cred_t [      N-1:0] avail_next;
  cred_t               cand_avail;
  cred_t               cand_incr;
  cred_t               cand_base;
  cred_t               rel_amount;

  assign rel_amount = cred_t'(cand_m1_q) + cred_t'(1);

  // Offered channel credit
  always_comb begin
    cand_avail = '0;
    for (int c = 0; c < N; c++) begin
      if (cand_onehot_q[c]) cand_avail = cand_avail | avail_q[c];
    end

    cand_incr = '0;
    for (int k = 0; k < Updates; k++) begin
      if (incr_valid_q[k] && (incr_chan_q[k] == cand_chan_q)) cand_incr = incr_step_q[k];
    end
    cand_base = cand_avail + cand_incr;
  end

  always_comb begin
    for (int k = 0; k < Updates; k++) incr_sum[k] = avail_q[incr_chan_q[k]] + incr_step_q[k];

    for (int c = 0; c < N; c++) begin
      avail_base[c] = avail_q[c];
      for (int k = 0; k < Updates; k++) begin
        if (incr_valid_q[k] && (incr_chan_q[k] == idx_t'(c))) avail_base[c] = incr_sum[k];
      end
    end

    for (int c = 0; c < N; c++) begin
      if (rel_issue && cand_onehot_q[c]) avail_next[c] = cand_base - rel_amount;
      else avail_next[c] = avail_base[c] + {{(CB - 1) {take_one[c] || take_two[c]}}, take_one[c]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) avail_q[c] <= '0;
    end else if (link.init) begin
      for (int c = 0; c < N; c++) avail_q[c] <= '0;
    end else begin
      for (int c = 0; c < N; c++) avail_q[c] <= avail_next[c];
    end
  end

  always_comb begin
    for (int c = 0; c < N; c++) begin
      ge1[c] = avail_q[c] != '0;
      ge2[c] = |avail_q[c][CB-1:1];
    end
  end

  // ===========================================================================
  // Consumed count
  // ===========================================================================

  // At most one channel consumes in a cycle. Its amount is registered and
  // added to S a cycle later, by channel, since nothing in the pick reads S.

  logic  spend_valid;
  idx_t  spend_chan;
  cred_t spend_amount;
  idx_t  take_chan;
  cred_t used_sum;

  always_comb begin
    take_chan = '0;
    for (int c = 0; c < N; c++) begin
      if (take_one[c] || take_two[c]) take_chan = take_chan | idx_t'(c);
    end
  end

  assign spend_valid = rel_issue || ((take_one | take_two) != '0);
  assign spend_chan = rel_issue ? cand_chan_q : take_chan;
  assign spend_amount = rel_issue ? rel_amount : ((take_two != '0) ? cred_t'(2) : cred_t'(1));
  assign used_sum = used_q[spend_chan_q] + spend_amount_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spend_valid_q  <= 1'b0;
      spend_chan_q   <= '0;
      spend_amount_q <= '0;
      for (int c = 0; c < N; c++) used_q[c] <= '0;
    end else if (link.init) begin
      spend_valid_q <= 1'b0;
      for (int c = 0; c < N; c++) used_q[c] <= '0;
    end else begin
      spend_valid_q  <= spend_valid;
      spend_chan_q   <= spend_chan;
      spend_amount_q <= spend_amount;
      for (int c = 0; c < N; c++) begin
        if (spend_valid_q && (spend_chan_q == idx_t'(c))) used_q[c] <= used_sum;
      end
    end
  end

  // ===========================================================================
  // Release timing
  // ===========================================================================

  // Ages count whole epochs of ctrl.release_idle cycles, so a channel becomes a
  // candidate after one to two epochs without activity. Zero turns release off.

  // Each epoch takes its length when it starts, so a write of RELEASE_IDLE
  // never moves the end of the running one. While release is off the epoch
  // is held at its start and follows the register. Ages already at 2 are
  // kept, so the scan and the offer test release_on, a copy of
  // epoch_limit != 0 that keeps the wide compare off the rel_valid path.
  assign tick = (epoch_limit != '0) && (epoch_q >= epoch_limit - 16'd1);
  assign epoch_start = link.init || tick || epoch_limit == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_q <= '0;
    else if (epoch_start) epoch_q <= '0;
    else epoch_q <= epoch_q + 16'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_limit <= '0;
      release_on  <= 1'b0;
    end else if (epoch_start) begin
      epoch_limit <= ctrl.release_idle;
      release_on  <= ctrl.release_idle != '0;
    end
  end

  logic  [N-1:0] active;
  cred_t         floor_cap;

  // The floor is registered so that the offer does not depend on the register
  // port in its own cycle. A new floor applies from the next cycle. It is
  // never below one beat, because an empty channel made ready on ge2 must keep
  // that credit until its first beat is staged and marks it busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) floor_cap <= '1;
    else if (32'(ctrl.release_floor) >= (32'd1 << CB)) floor_cap <= '1;
    else if (32'(ctrl.release_floor) < FloorMin) floor_cap <= cred_t'(FloorMin);
    else floor_cap <= cred_t'(ctrl.release_floor);
  end

  always_comb begin
    for (int c = 0; c < N; c++) active[c] = busy[c] || take_one[c] || take_two[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) age_q[c] <= '0;
    end else if (link.init) begin
      for (int c = 0; c < N; c++) age_q[c] <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (active[c]) age_q[c] <= '0;
        else if (tick && (age_q[c] != 2'(AgeIdle))) age_q[c] <= age_q[c] + 2'd1;
      end
    end
  end

  // ===========================================================================
  // Release candidate
  // ===========================================================================

  // A scan pointer visits one channel per cycle and latches the amount. It
  // stays on a channel until the surplus is gone. Only the scanned and the
  // offered channel are tested, each through one selector.

  typedef logic [CB:0] wide_t;

  cred_t scan_avail;
  cred_t scan_surplus;
  logic  scan_ok;
  logic  cand_idle;
  logic  cand_busy;
  wide_t cand_need;
  logic  cand_covered;
  logic  cand_live;

  assign scan_avail = avail_q[scan_q];
  assign scan_surplus = scan_avail - floor_cap;
  assign scan_ok = release_on && link.active && (age_q[scan_q] == 2'(AgeIdle)) && !busy[scan_q] &&
      (scan_avail > floor_cap);

  always_comb begin
    cand_idle = 1'b0;
    for (int c = 0; c < N; c++) begin
      if (cand_onehot_q[c]) cand_idle = cand_idle | (age_q[c] == 2'(AgeIdle));
    end
  end

  assign cand_busy = (cand_onehot_q & busy) != '0;

  // The offer is withdrawn when a raised release_floor no longer leaves room
  // for it, and the scan then latches a smaller amount. The floor sum is formed
  // beside the one-hot select to keep the sched loop shallow.
  assign cand_need = wide_t'(floor_cap) + wide_t'(cand_m1_q) + wide_t'(1);
  assign cand_covered = wide_t'(cand_avail) >= cand_need;
  assign cand_live    = cand_valid_q && release_on && cand_covered && link.active && cand_idle &&
      !cand_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q  <= 1'b0;
      cand_chan_q   <= '0;
      cand_onehot_q <= '0;
      cand_m1_q     <= '0;
      scan_q        <= '0;
    end else if (link.init) begin
      cand_valid_q  <= 1'b0;
      cand_onehot_q <= '0;
      scan_q        <= '0;
    end else if (cand_valid_q) begin
      if (rel_issue || !cand_live) begin
        cand_valid_q  <= 1'b0;
        cand_onehot_q <= '0;
      end
    end else begin
      if (!scan_ok) scan_q <= (32'(scan_q) == N - 1) ? '0 : scan_q + idx_t'(1);
      if (scan_ok) begin
        cand_valid_q <= 1'b1;
        cand_chan_q <= scan_q;
        cand_onehot_q <= N'(1) << scan_q;
        cand_m1_q <= (32'(scan_surplus) > RelMax) ? 5'(RelMax - 1) : 5'(scan_surplus - cred_t'(1));
      end
    end
  end

  assign rel_valid  = cand_live;
  assign rel_chan   = mc_chan_t'(cand_chan_q);
  assign rel_onehot = cand_onehot_q;
  assign rel_m1     = cand_m1_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Pending increase and consumed count of each channel as the peer sees them
  cred_t incr    [N];
  cred_t used_now[N];

  always_comb begin
    for (int c = 0; c < N; c++) begin
      incr[c] = '0;
      for (int k = 0; k < Updates; k++) begin
        if (incr_valid_q[k] && (incr_chan_q[k] == idx_t'(c))) incr[c] = incr_step_q[k];
      end
      used_now[c] = used_q[c];
      if (spend_valid_q && (spend_chan_q == idx_t'(c))) used_now[c] = used_sum;
    end
  end

  logic conserved;
  logic within_half;
  logic no_overdraw;

  always_comb begin
    conserved   = 1'b1;
    within_half = 1'b1;
    no_overdraw = 1'b1;
    for (int c = 0; c < N; c++) begin
      if (avail_q[c] + incr[c] != limit_q[c] - used_now[c]) conserved = 1'b0;
      if (avail_q[c] + incr[c] > HalfRange) within_half = 1'b0;
      if (take_one[c] && take_two[c]) no_overdraw = 1'b0;
      if (take_one[c] && !ge1[c]) no_overdraw = 1'b0;
      if (take_two[c] && !ge2[c]) no_overdraw = 1'b0;
    end
  end

  // Available plus pending credit equals L - S at every edge
  assert property (@(posedge clk) disable iff (!rst_n) conserved);

  // Holds while the peer keeps L - R within half the counter range
  assert property (@(posedge clk) disable iff (!rst_n) within_half);

  assert property (@(posedge clk) disable iff (!rst_n) no_overdraw);

  // One consuming channel per cycle, as the pick and the bypass grant
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_one | take_two));

  // Running epoch keeps its length
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_start |=> $stable(epoch_limit));

  // No offer while release is off
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> epoch_limit != '0);

  assert property (@(posedge clk) disable iff (!rst_n) rel_issue |-> rel_valid);

  assert property (@(posedge clk) disable iff (!rst_n) rel_issue |-> !(|(take_one | take_two)));

  // An offer leaves at least one beat of credit
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> wide_t'(avail_q[cand_chan_q]) >= wide_t'(cand_m1_q) + wide_t'(1 + FloorMin));

endmodule
