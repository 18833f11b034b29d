// =============================================================================
// tb_credgen.sv : credit generation against a reference model
// =============================================================================

module tb_credgen;

  import mc_pkg::*;

  localparam mc_cfg_t CFG = CFG_A;
  localparam int N = 256;
  localparam int BufCells = 2048;
  localparam int Modulus = 4096;
  localparam int Half = 2048;
  localparam int WindowMax = 2047;
  localparam int RelMax = 31;
  localparam int CreditBound = 12;
  localparam int RepeatBound = 200;
  localparam int SweepNormal = 2048;
  localparam int SweepBoost = 512;
  localparam int BoundPending = 8;

  // Build B instance: one take per sideband frame of 21.3 cycles
  localparam mc_cfg_t CFG_FRAME = CFG_B;
  localparam int FramePattern = 64;
  localparam int FrameTakes = 3;
  localparam int QueueBoundB = 2 * N + 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                       clk;
  logic                       rst_n;
  mc_link_ctl_t               link;
  mc_ctrl_t                   ctrl;
  mc_rx_evt_t                 evt;
  logic         [N-1:0][10:0] unused_now;
  logic                       peer_nak;
  mc_cred_upd_t [  1:0]       hdr_cred;
  logic                       hdr_cred_take;
  mc_tbl_req_t                tbl_req;
  logic         [ 15:0]       tbl_rdata;

  mc_credgen #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .evt          (evt),
      .unused       (unused_now),
      .peer_nak     (peer_nak),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata)
  );

  logic         [N-1:0][10:0] unused_now_b;
  mc_cred_upd_t [  1:0]       hdr_cred_b;
  logic                       hdr_cred_take_b;
  logic         [ 15:0]       tbl_rdata_b;

  // Head entries of build B moved to the tail
  int unsigned moves_b = 0;

  always @(posedge clk) if (u_dut_b.u_queue.rotate) moves_b++;

  // The events of u_dut that build B has credit and cells for, checked against
  // the build B model, which adds the occupancy hold
  mc_rx_evt_t evt_b;

  mc_credgen #(
      .CFG(CFG_FRAME)
  ) u_dut_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .evt          (evt_b),
      .unused       (unused_now_b),
      .peer_nak     (peer_nak),
      .hdr_cred     (hdr_cred_b),
      .hdr_cred_take(hdr_cred_take_b),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata_b)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference model of the receiver credit state
  // ===========================================================================

  int mL   [N];
  int mR   [N];
  int mF   [N];
  int mT   [N];
  int mB   [N];
  int mResv[N];
  int mCap [N];
  int mPool;

  // The update stage lags the events by one cycle, so the registers seen
  // at the outputs hold the model state of the step before
  int mU1  [N];
  int mL1  [N];
  bit init0;
  bit adj_on;
  int adj_chan;
  int adj_target;
  int adj_window;

  function automatic int wrap(int value);
    return ((value % Modulus) + Modulus) % Modulus;
  endfunction

  // Unused advertised credit, zero while L reads as behind R
  function automatic int unused(int chan);
    int diff;
    diff = wrap(mL[chan] - mR[chan]);
    return (diff >= Half) ? 0 : diff;
  endfunction

  function automatic int occupied(int chan);
    return wrap(mR[chan] - mF[chan]);
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < N; c++) begin
      mResv[c] = DefResvCells;
      mCap[c]  = DefCapCells;
      mT[c]    = DefResvCells;
      mB[c]    = 0;
      mL[c]    = DefResvCells;
      mR[c]    = 0;
      mF[c]    = 0;
    end
    mPool = BufCells - N * int'(DefResvCells);
    for (int c = 0; c < N; c++) begin
      mU1[c] = DefResvCells;
      mL1[c] = DefResvCells;
    end
    init0      = 1'b0;
    adj_on     = 1'b0;
    adj_chan   = 0;
    adj_target = 0;
  endfunction

  function automatic void model_check();
    int sum;
    sum = 0;
    for (int c = 0; c < N; c++) begin
      sum += mT[c];
      if (mB[c] < 0 || mT[c] > WindowMax)
        $fatal(1, "model: channel %0d T=%0d B=%0d out of range", c, mT[c], mB[c]);
      if (wrap(mT[c] - wrap(mL[c] - mF[c])) >= Half)
        $fatal(1, "model: channel %0d L-F exceeds T", c);
    end
    if (sum > BufCells) $fatal(1, "model: sum of windows %0d", sum);
    if (mPool != BufCells - sum) $fatal(1, "model: pool_free %0d, windows %0d", mPool, sum);
  endfunction

  // ===========================================================================
  // Build B model
  // ===========================================================================

  // Build B holds a channel with HoldCells occupied cells or more while they
  // are at least half its window
  localparam int HoldCells = 16;

  int bL   [N];
  int bR   [N];
  int bF   [N];
  int bT   [N];
  int bB   [N];
  int bResv[N];
  int bPool;
  int bU1  [N];
  int bL1  [N];
  bit b_adj_on;
  int b_adj_window;

  // Receives the hold alone refused, in all and in the current cycle
  int holds_b;
  int holds_now_b;
  int split_cycles_b;

  function automatic int unused_b(int chan);
    int diff;
    diff = wrap(bL[chan] - bR[chan]);
    return (diff >= Half) ? 0 : diff;
  endfunction

  function automatic int occupied_b(int chan);
    return wrap(bR[chan] - bF[chan]);
  endfunction

  function automatic void model_reset_b();
    for (int c = 0; c < N; c++) begin
      bResv[c] = DefResvCells;
      bT[c]    = DefResvCells;
      bB[c]    = 0;
      bL[c]    = DefResvCells;
      bR[c]    = 0;
      bF[c]    = 0;
      bU1[c]   = DefResvCells;
      bL1[c]   = DefResvCells;
    end
    bPool          = BufCells - N * int'(DefResvCells);
    b_adj_on       = 1'b0;
    holds_b        = 0;
    split_cycles_b = 0;
  endfunction

  function automatic void model_check_b();
    int sum;
    sum = 0;
    for (int c = 0; c < N; c++) begin
      sum += bT[c];
      if (bB[c] < 0 || bT[c] > WindowMax)
        $fatal(1, "build B model: channel %0d T=%0d B=%0d out of range", c, bT[c], bB[c]);
      if (wrap(bT[c] - wrap(bL[c] - bF[c])) >= Half)
        $fatal(1, "build B model: channel %0d L-F exceeds T", c);
    end
    if (bPool != BufCells - sum) $fatal(1, "build B model: pool_free %0d, windows %0d", bPool, sum);
  endfunction

  // Both models agree on every value that the outputs show
  function automatic bit models_agree();
    if (bPool != mPool) return 0;
    for (int c = 0; c < N; c++)
    if (bL[c] != mL[c] || bR[c] != mR[c] || bF[c] != mF[c] || bT[c] != mT[c] ||
        bB[c] != mB[c] || bResv[c] != mResv[c])
      return 0;
    return 1;
  endfunction

  // A receive or free that build B has no credit or cell for is dropped, and
  // a release is cut to the unused credit of build B
  function automatic mc_rx_evt_t events_b(mc_rx_evt_t all);
    mc_rx_evt_t kept;
    int         rx_taken  [N];
    int         free_taken[N];
    int         chan;
    int         count;
    kept = all;
    for (int c = 0; c < N; c++) begin
      rx_taken[c]   = 0;
      free_taken[c] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      chan = int'(all.recv_chan[k]);
      if (all.recv_valid[k] && all.recv_disc[k]) begin
        if (unused_b(chan) - rx_taken[chan] < 1) begin
          kept.recv_valid[k] = 1'b0;
          kept.recv_disc[k]  = 1'b0;
        end
      end else if (all.recv_valid[k]) begin
        if (unused_b(chan) - rx_taken[chan] >= 1) rx_taken[chan]++;
        else kept.recv_valid[k] = 1'b0;
      end
      chan = int'(all.free_chan[k]);
      if (all.free_valid[k]) begin
        if (occupied_b(chan) - free_taken[chan] >= 1) free_taken[chan]++;
        else kept.free_valid[k] = 1'b0;
      end
    end
    if (all.rel_valid) begin
      chan  = int'(all.rel_chan);
      count = unused_b(chan) - rx_taken[chan];
      if (count > int'(all.rel_count)) count = int'(all.rel_count);
      if (count < 1) kept.rel_valid = 1'b0;
      else kept.rel_count = 6'(count);
    end
    return kept;
  endfunction

  // ===========================================================================
  // Stimulus of the current cycle
  // ===========================================================================

  mc_rx_evt_t  nx_evt;
  logic        nx_take;
  logic        nx_nak;
  logic        nx_init;
  logic        nx_resume;
  logic        active;
  mc_tbl_req_t nx_tbl;
  int          share_shift;
  int          rx_use      [N];
  int          free_use    [N];

  function automatic void clear_next();
    nx_evt    = '0;
    nx_take   = 1'b0;
    nx_nak    = 1'b0;
    nx_init   = 1'b0;
    nx_resume = 1'b0;
    nx_tbl    = '0;
    for (int c = 0; c < N; c++) begin
      rx_use[c]   = 0;
      free_use[c] = 0;
    end
  endfunction

  function automatic bit add_recv(int chan);
    for (int k = 0; k < 2; k++) begin
      if (!nx_evt.recv_valid[k]) begin
        if (unused(chan) - rx_use[chan] < 1) return 0;
        nx_evt.recv_valid[k] = 1'b1;
        nx_evt.recv_chan[k]  = mc_chan_t'(chan);
        rx_use[chan]++;
        return 1;
      end
    end
    return 0;
  endfunction

  // A discard needs one credit at its check but leaves U alone, so it uses
  // none of the credit of the cycle
  function automatic bit add_disc(int chan);
    for (int k = 0; k < 2; k++) begin
      if (!nx_evt.recv_valid[k]) begin
        if (unused(chan) - rx_use[chan] < 1) return 0;
        nx_evt.recv_valid[k] = 1'b1;
        nx_evt.recv_disc[k]  = 1'b1;
        nx_evt.recv_chan[k]  = mc_chan_t'(chan);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit add_free(int chan);
    for (int k = 0; k < 2; k++) begin
      if (!nx_evt.free_valid[k]) begin
        if (occupied(chan) - free_use[chan] < 1) return 0;
        nx_evt.free_valid[k] = 1'b1;
        nx_evt.free_chan[k]  = mc_chan_t'(chan);
        free_use[chan]++;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit add_release(int chan, int count);
    if (nx_evt.rel_valid || count < 1 || count > RelMax) return 0;
    if (unused(chan) - rx_use[chan] < count) return 0;
    nx_evt.rel_valid = 1'b1;
    nx_evt.rel_chan  = mc_chan_t'(chan);
    nx_evt.rel_count = 6'(count);
    rx_use[chan] += count;
    return 1;
  endfunction

  function automatic void tbl_write(mc_tbl_e tbl, int chan, int value);
    nx_tbl.wr    = 1'b1;
    nx_tbl.tbl   = tbl;
    nx_tbl.chan  = mc_chan_t'(chan);
    nx_tbl.wdata = 16'(value);
  endfunction

  function automatic void tbl_read(mc_tbl_e tbl, int chan);
    nx_tbl.rd   = 1'b1;
    nx_tbl.tbl  = tbl;
    nx_tbl.chan = mc_chan_t'(chan);
  endfunction

  // ===========================================================================
  // Delivery bookkeeping
  // ===========================================================================

  longint now;
  longint active_now;
  longint headers;
  bit     bound_mode;
  bit     repeat_mode;
  bit     repeat_hold;
  int     sent_count;
  bit     sent_valid           [N];
  int     last_sent            [N];
  longint wait_start           [N];
  bit     wait_bound           [N];
  int     waiting;
  longint repeat_start         [N];
  bit     repeat_wait          [N];
  longint last_header          [N];
  bit     swept                [N];
  int     swept_count;
  bit     sweep_on;
  longint sweep_start;
  int     worst_credit;
  int     worst_bounded;
  int     worst_checked_repeat;
  int     worst_repeat;
  int     worst_gap;
  int     bound_hits;
  int     repeat_hits;
  int     sweeps;
  int     exp_rdata;
  int     exp_rdata_b;
  bit     rdata_valid;

  function automatic void start_sweep();
    sweep_on    = 1'b1;
    sweep_start = headers;
    swept_count = 0;
    for (int c = 0; c < N; c++) swept[c] = 1'b0;
  endfunction

  // The calendar may carry a channel long before its entry in the full queue
  // leaves after initialization, so repeats are checked once every channel has
  // been sent.
  function automatic void forget_sent();
    repeat_hold = 1'b1;
    sent_count  = 0;
    for (int c = 0; c < N; c++) begin
      sent_valid[c]  = 1'b0;
      repeat_wait[c] = 1'b0;
      last_header[c] = headers;
    end
  endfunction

  // One update committed into a header
  function automatic void note_send(int chan, int limit);
    int step;

    if (sent_valid[chan]) begin
      step = wrap(limit - last_sent[chan]);
      if (step >= Half)
        $fatal(1, "channel %0d limit moved back from %0d to %0d", chan, last_sent[chan], limit);
    end

    if (wait_start[chan] >= 0 && wait_start[chan] + 1 < now) begin
      if (now - wait_start[chan] > worst_credit) worst_credit = int'(now - wait_start[chan]);
      if (wait_bound[chan]) begin
        bound_hits++;
        if (now - wait_start[chan] > worst_bounded) worst_bounded = int'(now - wait_start[chan]);
        if (now - wait_start[chan] > CreditBound)
          $fatal(1, "channel %0d credit took %0d cycles", chan, now - wait_start[chan]);
      end
      wait_start[chan] = -1;
      waiting--;
    end

    if (repeat_wait[chan] && repeat_start[chan] < active_now) begin
      if (active_now - repeat_start[chan] > worst_repeat)
        worst_repeat = int'(active_now - repeat_start[chan]);
      if (repeat_mode && !repeat_hold) begin
        repeat_hits++;
        if (active_now - repeat_start[chan] > worst_checked_repeat)
          worst_checked_repeat = int'(active_now - repeat_start[chan]);
        if (active_now - repeat_start[chan] > RepeatBound)
          $fatal(1, "channel %0d repeat after %0d cycles", chan, active_now - repeat_start[chan]);
      end
      repeat_wait[chan] = 1'b0;
    end
    if (!sent_valid[chan] || last_sent[chan] != limit) begin
      repeat_wait[chan]  = 1'b1;
      repeat_start[chan] = active_now;
    end

    if (!sent_valid[chan]) sent_count++;
    sent_valid[chan]  = 1'b1;
    last_sent[chan]   = limit;
    last_header[chan] = headers;
    if (sweep_on && !swept[chan]) begin
      swept[chan] = 1'b1;
      swept_count++;
    end
  endfunction

  function automatic void check_calendar();
    for (int c = 0; c < N; c++) begin
      if (headers - last_header[c] > worst_gap) worst_gap = int'(headers - last_header[c]);
      if (headers - last_header[c] > SweepNormal)
        $fatal(1, "channel %0d not sent for %0d headers", c, headers - last_header[c]);
    end
    if (sweep_on) begin
      if (swept_count == N) begin
        sweep_on = 1'b0;
        sweeps++;
      end else if (headers - sweep_start >= SweepBoost) begin
        $fatal(1, "boosted sweep incomplete after %0d headers (%0d channels)",
               headers - sweep_start, swept_count);
      end
    end
  endfunction

  // Repeat ages count from here, after a phase with a slow framer
  function automatic void check_repeats();
    repeat_mode = 1'b1;
    for (int c = 0; c < N; c++) if (repeat_wait[c]) repeat_start[c] = active_now;
  endfunction

  // ===========================================================================
  // Build B bookkeeping, counted in takes
  // ===========================================================================

  longint takes_b;
  bit     sent_valid_b  [N];
  int     last_sent_b   [N];
  longint change_cycle_b[N];
  longint change_take_b [N];
  longint last_take_b   [N];
  bit     swept_b       [N];
  int     swept_count_b;
  bit     sweep_on_b;
  longint sweep_start_b;
  int     sweeps_b;
  int     worst_wait_b;
  int     worst_gap_b;
  int     waits_b;

  function automatic void start_sweep_b();
    sweep_on_b    = 1'b1;
    sweep_start_b = takes_b;
    swept_count_b = 0;
    for (int c = 0; c < N; c++) swept_b[c] = 1'b0;
  endfunction

  // Build B leaves its queue empty at initialization, so the limits that the
  // initialization sets are checked by the sweep bound only.
  function automatic void forget_sent_b();
    for (int c = 0; c < N; c++) begin
      sent_valid_b[c]  = 1'b0;
      change_take_b[c] = -1;
      last_take_b[c]   = takes_b;
    end
  endfunction

  function automatic void note_send_b(int chan, int limit);
    if (sent_valid_b[chan] && wrap(limit - last_sent_b[chan]) >= Half)
      $fatal(
          1, "build B channel %0d limit moved back from %0d to %0d", chan, last_sent_b[chan], limit
      );
    if (change_take_b[chan] >= 0 && change_cycle_b[chan] + 1 < now) begin
      waits_b++;
      if (takes_b - change_take_b[chan] > worst_wait_b)
        worst_wait_b = int'(takes_b - change_take_b[chan]);
      if (takes_b - change_take_b[chan] > QueueBoundB)
        $fatal(
            1, "build B channel %0d credit waited %0d takes", chan, takes_b - change_take_b[chan]
        );
      change_take_b[chan] = -1;
    end
    sent_valid_b[chan] = 1'b1;
    last_sent_b[chan]  = limit;
    last_take_b[chan]  = takes_b;
    if (sweep_on_b && !swept_b[chan]) begin
      swept_b[chan] = 1'b1;
      swept_count_b++;
    end
  endfunction

  function automatic void check_calendar_b();
    for (int c = 0; c < N; c++) begin
      if (takes_b - last_take_b[c] > worst_gap_b) worst_gap_b = int'(takes_b - last_take_b[c]);
      if (takes_b - last_take_b[c] > SweepNormal)
        $fatal(1, "build B channel %0d not sent for %0d takes", c, takes_b - last_take_b[c]);
    end
    if (sweep_on_b) begin
      if (swept_count_b == N) begin
        sweep_on_b = 1'b0;
        sweeps_b++;
      end else if (takes_b - sweep_start_b >= SweepBoost) begin
        $fatal(1, "build B sweep incomplete after %0d takes (%0d channels)",
               takes_b - sweep_start_b, swept_count_b);
      end
    end
  endfunction

  // A change of L that is not yet in any header
  function automatic void note_change(int chan);
    if (wait_start[chan] < 0) begin
      waiting++;
      wait_start[chan] = now;
      wait_bound[chan] = bound_mode && waiting <= BoundPending;
    end
  endfunction

  function automatic void note_change_b(int chan);
    if (change_take_b[chan] < 0) begin
      change_take_b[chan]  = takes_b;
      change_cycle_b[chan] = now;
    end
  endfunction

  // ===========================================================================
  // Model update for the committed cycle
  // ===========================================================================

  function automatic void model_step();
    int share;
    int grown;
    int returned;
    int nth;
    int chan;
    int count;
    int fall;
    int old_limit[N];

    for (int c = 0; c < N; c++) begin
      old_limit[c] = mL[c];
      mU1[c]       = wrap(mL[c] - mR[c]);
      mL1[c]       = mL[c];
    end
    init0      = nx_init;
    share      = mPool >> share_shift;
    grown      = 0;
    returned   = 0;
    nth        = 0;

    adj_window = mT[adj_chan];

    // Receives, where a discard is a receive and a free of one record
    for (int k = 0; k < 2; k++) begin
      if (nx_evt.recv_valid[k] && nx_evt.recv_disc[k]) begin
        chan = int'(nx_evt.recv_chan[k]);
        mR[chan] = wrap(mR[chan] + 1);
        mF[chan] = wrap(mF[chan] + 1);
        mL[chan] = wrap(mL[chan] + 1);
      end else if (nx_evt.recv_valid[k]) begin
        nth++;
        chan = int'(nx_evt.recv_chan[k]);
        mR[chan] = wrap(mR[chan] + 1);
        if (mB[chan] < share && mB[chan] < mCap[chan] && mT[chan] < WindowMax && mPool >= nth) begin
          mB[chan]++;
          mT[chan]++;
          mL[chan] = wrap(mL[chan] + 1);
          grown++;
          if (chan == adj_chan) adj_window++;
        end
      end
    end

    // Frees
    for (int k = 0; k < 2; k++) begin
      if (nx_evt.free_valid[k]) begin
        chan = int'(nx_evt.free_chan[k]);
        mF[chan] = wrap(mF[chan] + 1);
        if (mB[chan] > share) begin
          mB[chan]--;
          mT[chan]--;
          returned++;
        end else begin
          mL[chan] = wrap(mL[chan] + 1);
        end
      end
    end

    // Release
    if (nx_evt.rel_valid) begin
      chan = int'(nx_evt.rel_chan);
      count = int'(nx_evt.rel_count);
      fall = (count < mB[chan]) ? count : mB[chan];
      mR[chan] = wrap(mR[chan] + count);
      mF[chan] = wrap(mF[chan] + count);
      mB[chan] -= fall;
      mT[chan] -= fall;
      mL[chan] = wrap(mL[chan] + count - fall);
      returned += fall;
    end

    // Tables, after the events of the cycle
    if (nx_tbl.wr && nx_tbl.tbl == TBL_CAP) mCap[nx_tbl.chan] = int'(nx_tbl.wdata[11:0]);

    // Reservation change in progress, one cell per cycle
    if (adj_on) begin
      chan = adj_chan;
      if (mResv[chan] < adj_target) begin
        if (mPool >= nth + 1 && adj_window < WindowMax) begin
          mResv[chan]++;
          mT[chan]++;
          grown++;
        end else begin
          adj_on = 1'b0;
        end
      end else if (mResv[chan] > adj_target) begin
        mResv[chan]--;
        mB[chan]++;
      end else begin
        adj_on = 1'b0;
      end
    end
    if (nx_tbl.wr && nx_tbl.tbl == TBL_RESV && !active) begin
      adj_on     = 1'b1;
      adj_chan   = int'(nx_tbl.chan);
      adj_target = (int'(nx_tbl.wdata) > WindowMax) ? WindowMax : int'(nx_tbl.wdata);
    end

    mPool = mPool - grown + returned;

    // Initialization, after everything else of the cycle
    if (nx_init) begin
      for (int c = 0; c < N; c++) begin
        mF[c] = wrap(mF[c] - mR[c]);
        mR[c] = 0;
        mL[c] = wrap(mF[c] + mT[c]);
      end
    end

    for (int c = 0; c < N; c++) if (mL[c] != old_limit[c]) note_change(c);
    model_check();
  endfunction

  // The rules of model_step with the occupancy hold of build B. The hold reads
  // the occupied cells and the window as left by the receives before it.
  function automatic void model_step_b(mc_rx_evt_t ev);
    int share;
    int grown;
    int returned;
    int nth;
    int chan;
    int count;
    int fall;
    int busy;
    bit below;
    bit held;
    int old_limit[N];

    for (int c = 0; c < N; c++) begin
      old_limit[c] = bL[c];
      bU1[c]       = wrap(bL[c] - bR[c]);
      bL1[c]       = bL[c];
    end
    share        = bPool >> share_shift;
    grown        = 0;
    returned     = 0;
    nth          = 0;
    holds_now_b  = 0;
    b_adj_window = bT[adj_chan];

    // Receives and discards
    for (int k = 0; k < 2; k++) begin
      if (ev.recv_valid[k] && ev.recv_disc[k]) begin
        chan = int'(ev.recv_chan[k]);
        bR[chan] = wrap(bR[chan] + 1);
        bF[chan] = wrap(bF[chan] + 1);
        bL[chan] = wrap(bL[chan] + 1);
      end else if (ev.recv_valid[k]) begin
        nth++;
        chan = int'(ev.recv_chan[k]);
        busy = occupied_b(chan);
        bR[chan] = wrap(bR[chan] + 1);
        below = bB[chan] < share && bB[chan] < mCap[chan] && bT[chan] < WindowMax && bPool >= nth;
        held = busy >= HoldCells && 2 * busy >= bT[chan];
        if (below && held) holds_now_b++;
        if (below && !held) begin
          bB[chan]++;
          bT[chan]++;
          bL[chan] = wrap(bL[chan] + 1);
          grown++;
          if (chan == adj_chan) b_adj_window++;
        end
      end
    end

    // Frees
    for (int k = 0; k < 2; k++) begin
      if (ev.free_valid[k]) begin
        chan = int'(ev.free_chan[k]);
        bF[chan] = wrap(bF[chan] + 1);
        if (bB[chan] > share) begin
          bB[chan]--;
          bT[chan]--;
          returned++;
        end else begin
          bL[chan] = wrap(bL[chan] + 1);
        end
      end
    end

    // Release
    if (ev.rel_valid) begin
      chan = int'(ev.rel_chan);
      count = int'(ev.rel_count);
      fall = (count < bB[chan]) ? count : bB[chan];
      bR[chan] = wrap(bR[chan] + count);
      bF[chan] = wrap(bF[chan] + count);
      bB[chan] -= fall;
      bT[chan] -= fall;
      bL[chan] = wrap(bL[chan] + count - fall);
      returned += fall;
    end

    // Reservation change in progress, one cell per cycle
    if (b_adj_on) begin
      chan = adj_chan;
      if (bResv[chan] < adj_target) begin
        if (bPool >= nth + 1 && b_adj_window < WindowMax) begin
          bResv[chan]++;
          bT[chan]++;
          grown++;
        end else begin
          b_adj_on = 1'b0;
        end
      end else if (bResv[chan] > adj_target) begin
        bResv[chan]--;
        bB[chan]++;
      end else begin
        b_adj_on = 1'b0;
      end
    end
    if (nx_tbl.wr && nx_tbl.tbl == TBL_RESV && !active) b_adj_on = 1'b1;

    bPool = bPool - grown + returned;

    // Initialization, after everything else of the cycle
    if (nx_init) begin
      for (int c = 0; c < N; c++) begin
        bF[c] = wrap(bF[c] - bR[c]);
        bR[c] = 0;
        bL[c] = wrap(bF[c] + bT[c]);
      end
    end

    holds_b += holds_now_b;
    for (int c = 0; c < N; c++) if (bL[c] != old_limit[c]) note_change_b(c);
    model_check_b();
  endfunction

  // ===========================================================================
  // Cycle: check at the falling edge, then drive and commit
  // ===========================================================================

  function automatic void check_outputs();
    int expect_limit;
    for (int c = 0; c < N; c++) begin
      if (mU1[c] >= Half) $fatal(1, "model: channel %0d unused credit below zero", c);
      if (unused_now[c] !== 11'(mU1[c]))
        $fatal(1, "unused credit of channel %0d is %0d, expected %0d", c, unused_now[c], mU1[c]);
      if (u_dut.limit[c] !== 12'(mL1[c]))
        $fatal(1, "limit of channel %0d is %0d, expected %0d", c, u_dut.limit[c], mL1[c]);
      if (u_dut_b.limit[c] !== 12'(bL1[c]))
        $fatal(1, "build B limit of channel %0d is %0d, expected %0d", c, u_dut_b.limit[c], bL1[c]);
    end
    if (active) begin
      for (int k = 0; k < 2; k++) begin
        expect_limit = init0 ? 0 : mL1[hdr_cred[k].chan];
        if ($isunknown(hdr_cred[k]) || int'(hdr_cred[k].limit) != expect_limit)
          $fatal(
              1,
              "slot %0d presents channel %0d limit %0d, model %0d",
              k,
              hdr_cred[k].chan,
              hdr_cred[k].limit,
              expect_limit
          );
      end
    end

    // Build B matches its own model, and build A on every channel where the
    // two models agree
    for (int c = 0; c < N; c++) begin
      if (bU1[c] >= Half) $fatal(1, "build B model: channel %0d unused credit below zero", c);
      if (unused_now_b[c] !== 11'(bU1[c]))
        $fatal(
            1,
            "build B unused credit of channel %0d is %0d, expected %0d",
            c,
            unused_now_b[c],
            bU1[c]
        );
      if (bU1[c] == mU1[c] && bL1[c] == mL1[c] && unused_now_b[c] !== unused_now[c])
        $fatal(1, "build B unused credit of channel %0d differs from build A", c);
    end
    if (active) begin
      for (int k = 0; k < 2; k++) begin
        expect_limit = init0 ? 0 : bL1[hdr_cred_b[k].chan];
        if ($isunknown(hdr_cred_b[k]) || int'(hdr_cred_b[k].limit) != expect_limit)
          $fatal(
              1,
              "build B slot %0d presents channel %0d limit %0d, model %0d",
              k,
              hdr_cred_b[k].chan,
              hdr_cred_b[k].limit,
              expect_limit
          );
      end
    end
    if (rdata_valid && int'(tbl_rdata_b) != exp_rdata_b)
      $fatal(1, "build B tbl_rdata %0d, expected %0d", tbl_rdata_b, exp_rdata_b);
    if (rdata_valid && int'(tbl_rdata) != exp_rdata)
      $fatal(1, "tbl_rdata %0d, expected %0d", tbl_rdata, exp_rdata);
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    now++;
    if (active) active_now++;
    check_outputs();
    clear_next();
  endtask

  // The build B framer takes in cycles 0, 21 and 42 of every 64
  function automatic bit frame_take();
    int phase;
    phase = int'(now % FramePattern);
    return active && !init0 && phase % (FramePattern / FrameTakes) == 0 &&
        phase < FramePattern / FrameTakes * FrameTakes;
  endfunction

  function automatic void commit();
    bit agreed;
    if (!active || init0) nx_take = 1'b0;

    evt              = nx_evt;
    evt_b            = events_b(nx_evt);
    hdr_cred_take    = nx_take;
    hdr_cred_take_b  = frame_take();
    peer_nak         = nx_nak;
    tbl_req          = nx_tbl;
    link.init        = nx_init;
    link.resume      = nx_resume;
    link.active      = active;
    ctrl.share_shift = 4'(share_shift);

    if (nx_tbl.rd) begin
      rdata_valid = 1'b1;
      case (nx_tbl.tbl)
        TBL_RESV: exp_rdata = mResv[nx_tbl.chan];
        TBL_CAP:  exp_rdata = mCap[nx_tbl.chan];
        default:  exp_rdata = 0;
      endcase
      exp_rdata_b = (nx_tbl.tbl == TBL_RESV) ? bResv[nx_tbl.chan] : exp_rdata;
    end

    if (nx_take) begin
      headers++;
      for (int k = 0; k < 2; k++) note_send(int'(hdr_cred[k].chan), int'(hdr_cred[k].limit));
      check_calendar();
      if (repeat_hold && sent_count == N) begin
        repeat_hold = 1'b0;
        for (int c = 0; c < N; c++) if (repeat_wait[c]) repeat_start[c] = active_now;
      end
    end

    if (hdr_cred_take_b) begin
      takes_b++;
      for (int k = 0; k < 2; k++) note_send_b(int'(hdr_cred_b[k].chan), int'(hdr_cred_b[k].limit));
      check_calendar_b();
    end

    // The models may part only in a cycle in which the hold refuses a receive
    agreed = models_agree();
    model_step_b(evt_b);
    model_step();
    if (!models_agree()) begin
      split_cycles_b++;
      if (agreed && holds_now_b == 0) $fatal(1, "build B model parted from build A without a hold");
    end

    if (nx_init) forget_sent();
    if (nx_init) forget_sent_b();
    if (nx_nak || nx_init || nx_resume) start_sweep();
    if (nx_nak || nx_init || nx_resume) start_sweep_b();

    if (bound_mode) begin
      for (int c = 0; c < N; c++)
      if (wait_start[c] >= 0 && wait_bound[c] && now - wait_start[c] > CreditBound)
        $fatal(1, "channel %0d credit pending for %0d cycles", c, now - wait_start[c]);
    end
  endfunction

  task automatic idle(int cycles, int take_pct = 100);
    repeat (cycles) begin
      next_cycle();
      nx_take = ($urandom_range(99) < take_pct);
      commit();
    end
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  int base_chan;
  int span;
  int recv_pct;
  int disc_pct;
  int free_pct;
  int rel_pct;
  int take_pct;
  int nak_permille;
  int cap_permille;

  function automatic void random_events();
    int chan;
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(99) < disc_pct) begin
        for (int tries = 0; tries < 8; tries++) begin
          chan = base_chan + int'($urandom_range(span - 1));
          if (add_disc(chan)) break;
        end
      end else if ($urandom_range(99) < recv_pct) begin
        for (int tries = 0; tries < 8; tries++) begin
          chan = base_chan + int'($urandom_range(span - 1));
          if (add_recv(chan)) break;
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(99) < free_pct) begin
        for (int tries = 0; tries < 8; tries++) begin
          chan = base_chan + int'($urandom_range(span - 1));
          if (add_free(chan)) break;
        end
      end
    end
    if ($urandom_range(99) < rel_pct) begin
      chan = base_chan + int'($urandom_range(span - 1));
      if (unused(chan) - rx_use[chan] >= 1) begin
        void'(add_release(
            chan,
            1 + int'($urandom_range(
                ((unused(
                    chan
                ) - rx_use[chan]) < RelMax ? (unused(
                    chan
                ) - rx_use[chan]) : RelMax) - 1))
        ));
      end
    end
    if ($urandom_range(999) < cap_permille)
      tbl_write(TBL_CAP, base_chan + int'($urandom_range(span - 1)), int'($urandom_range(600)));
  endfunction

  task automatic traffic(int cycles);
    repeat (cycles) begin
      next_cycle();
      random_events();
      nx_take = ($urandom_range(99) < take_pct);
      nx_nak  = ($urandom_range(999) < nak_permille);
      commit();
    end
  endtask

  task automatic set_traffic(int base, int width, int recv, int free, int rel, int take,
                             int disc = 10);
    base_chan    = base;
    span         = width;
    recv_pct     = recv;
    disc_pct     = disc;
    free_pct     = free;
    rel_pct      = rel;
    take_pct     = take;
    nak_permille = 0;
    cap_permille = 0;
  endtask

  // Empty every channel of the range
  task automatic drain_cells(int base, int width);
    forever begin
      int left;
      left = 0;
      next_cycle();
      for (int c = base; c < base + width; c++) begin
        left += occupied(c);
        void'(add_free(c));
        void'(add_free(c));
      end
      nx_take = 1'b1;
      commit();
      if (left == 0) break;
    end
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  task automatic test_tables();
    next_cycle();
    tbl_read(TBL_RESV, 0);
    commit();
    next_cycle();
    tbl_read(TBL_CAP, 255);
    commit();
    next_cycle();
    tbl_read(TBL_QUANTUM, 17);
    commit();
    next_cycle();
    tbl_write(TBL_CAP, 9, 100);
    commit();
    next_cycle();
    tbl_read(TBL_CAP, 9);
    commit();

    // Raise, cut, and a raise replaced while in progress
    next_cycle();
    tbl_write(TBL_RESV, 5, 12);
    commit();
    next_cycle();
    tbl_read(TBL_RESV, 5);
    commit();
    idle(12, 0);
    next_cycle();
    tbl_read(TBL_RESV, 5);
    commit();
    next_cycle();
    tbl_write(TBL_RESV, 6, 2);
    commit();
    idle(4, 0);
    next_cycle();
    tbl_read(TBL_RESV, 6);
    commit();
    next_cycle();
    tbl_write(TBL_RESV, 7, 5000);
    commit();
    idle(9, 0);
    next_cycle();
    tbl_read(TBL_RESV, 7);
    tbl_write(TBL_RESV, 7, 6);
    commit();
    idle(8, 0);
    next_cycle();
    tbl_read(TBL_RESV, 7);
    commit();
    idle(2, 0);
    if (mResv[5] != 12 || mResv[6] != 2 || mResv[7] != 6 || mCap[9] != 100 || adj_on)
      $fatal(
          1,
          "table setup not taken by the model: %0d %0d %0d %0d %0d",
          mResv[5],
          mResv[6],
          mResv[7],
          mCap[9],
          adj_on
      );
  endtask

  task automatic do_init(int gap_cycles = 4);
    active = 1'b0;
    idle(gap_cycles, 0);
    next_cycle();
    nx_init = 1'b1;
    commit();
    idle(2, 0);
    active = 1'b1;
  endtask

  task automatic do_retrain(int gap_cycles);
    active = 1'b0;
    repeat (gap_cycles) begin
      next_cycle();
      for (int c = 0; c < N; c += 17) void'(add_free(c));
      commit();
    end
    next_cycle();
    nx_resume = 1'b1;
    commit();
    active = 1'b1;
  endtask

  // Receive a few cells on each channel of a range
  task automatic fill(int base, int width, int cells);
    for (int c = base; c < base + width; c++) begin
      for (int i = 0; i < cells; i++) begin
        next_cycle();
        void'(add_recv(c));
        nx_take = 1'b1;
        commit();
      end
    end
  endtask

  // Eight channels change L in consecutive cycles from a quiet link
  task automatic test_bound(int variant);
    idle(400);
    bound_mode = 1'b1;
    if (variant == 2) begin
      next_cycle();
      nx_nak  = 1'b1;
      nx_take = 1'b1;
      commit();
      idle(2);
    end
    if (variant == 1) begin
      next_cycle();
      void'(add_recv(30));
      void'(add_recv(31));
      void'(add_free(20));
      void'(add_free(21));
      void'(add_release(32, 4));
      nx_take = 1'b1;
      commit();
      next_cycle();
      void'(add_free(22));
      void'(add_free(23));
      void'(add_recv(33));
      nx_take = 1'b1;
      commit();
    end else begin
      for (int i = 0; i < 4; i++) begin
        next_cycle();
        void'(add_free(20 + 2 * i));
        void'(add_free(21 + 2 * i));
        nx_take = 1'b1;
        commit();
      end
    end
    idle(40);
    if (waiting != 0) $fatal(1, "%0d channels still waiting after the bound test", waiting);
    bound_mode = 1'b0;
  endtask

  // A free whose update lands in the cycle the presented entry is taken. The
  // update stage runs a cycle after the event, so the free comes one cycle
  // before the take in half of the rounds and with the take in the others.
  task automatic test_requeue();
    int target;
    int other;
    bit early;
    bit freed;
    int landed;
    bound_mode = 1'b1;
    landed     = 0;
    for (int i = 0; i < 32; i++) begin
      idle(300);
      target = 40 + (i % 16);
      other  = 56 + (i % 8);
      early  = (i / 2) % 2 == 1;
      freed  = 1'b0;
      next_cycle();
      if (i % 2 == 1) void'(add_free(other));
      void'(add_free(target));
      nx_take = 1'b1;
      commit();
      while (1) begin
        bit shown;
        next_cycle();
        shown = hdr_cred[0].chan == mc_chan_t'(target) || hdr_cred[1].chan == mc_chan_t'(target);
        if (shown && (!early || freed)) begin
          nx_take = 1'b1;
          if (!early && !add_free(target)) $fatal(1, "re-queue test ran out of cells on %0d", target);
          if (early) landed++;
          commit();
          break;
        end
        if (shown && early) begin
          if (!add_free(target)) $fatal(1, "re-queue test ran out of cells on %0d", target);
          freed = 1'b1;
        end else begin
          freed = 1'b0;
        end
        nx_take = 1'b0;
        commit();
        if (now - wait_start[target] > 30 && wait_start[target] >= 0)
          $fatal(1, "channel %0d never presented", target);
      end
      idle(30);
      if (wait_start[target] >= 0) $fatal(1, "re-queued change on %0d never sent", target);
    end
    if (landed != 16) $fatal(1, "%0d frees landed on the pop cycle, expected 16", landed);
    bound_mode = 1'b0;
  endtask

  // A busy queue leaves the calendar only its minimum share, so single changes
  // on quiet channels depend on their repeat and the calendar on its own slot.
  task automatic test_busy(int cycles);
    int quiet;
    fill(216, 32, 6);
    idle(300);
    set_traffic(200, 16, 100, 100, 0, 100);
    quiet = 216;
    for (int i = 0; i < cycles; i++) begin
      next_cycle();
      random_events();
      if (i % 40 == 0) begin
        if (nx_evt.free_valid[1]) free_use[nx_evt.free_chan[1]]--;
        nx_evt.free_valid[1] = 1'b0;
        if (!add_free(quiet)) $fatal(1, "busy test ran out of cells on %0d", quiet);
        quiet = (quiet == 247) ? 216 : quiet + 1;
      end
      nx_take = 1'b1;
      commit();
    end
    drain_cells(200, 48);
    idle(300);
  endtask

  // Bring pool_free down to a target with single growing receives
  task automatic shrink_pool(int target, int from = 64);
    int chan;
    chan = from;
    while (mPool > target) begin
      next_cycle();
      while (!(mB[chan] < (mPool >> share_shift) && mB[chan] < mCap[chan] && unused(
          chan
      ) >= 1)) begin
        chan++;
        if (chan == N) $fatal(1, "no channel left to borrow");
      end
      void'(add_recv(chan));
      nx_take = 1'b1;
      commit();
    end
  endtask

  function automatic int fresh_channel(int from);
    for (int c = from; c < N; c++) if (mB[c] == 0 && unused(c) >= 2 && mCap[c] > 0) return c;
    $fatal(1, "no fresh channel");
    return 0;
  endfunction

  // Two receives on channels below their share while pool_free is 0, 1 or 2
  task automatic two_growths(int from, int expect_growth);
    int first;
    int second;
    int pool_before;
    first = fresh_channel(from);
    second = fresh_channel(first + 1);
    pool_before = mPool;
    next_cycle();
    void'(add_recv(first));
    void'(add_recv(second));
    nx_take = 1'b1;
    commit();
    if (pool_before - mPool != expect_growth)
      $fatal(
          1,
          "pool_free %0d: model grew %0d, expected %0d",
          pool_before,
          pool_before - mPool,
          expect_growth
      );
    idle(4);
  endtask

  // A stalled channel alone borrows until the share rule or its cap stops it.
  // In build B the hold stops it once HoldCells are occupied, because with a
  // reservation of at most HoldCells they are then half its window or more.
  task automatic test_stalled_alone(int chan);
    int pool_start;
    int limit_start;
    int limit_start_b;
    int expect_borrow;
    int share;
    int count;

    pool_start = mPool;
    limit_start = mL[chan];
    limit_start_b = bL[chan];
    if (bB[chan] != 0 || occupied_b(chan) != 0 || bResv[chan] > HoldCells)
      $fatal(1, "build B stalled channel %0d does not start empty", chan);

    // Two receives a cycle, and the second one compares against the share of
    // the cycle start, so the channel can end one cell past half of the pool
    expect_borrow = 0;
    forever begin
      share = pool_start - expect_borrow;
      if (expect_borrow >= share || expect_borrow >= mCap[chan]) break;
      if (expect_borrow + 1 < share && expect_borrow + 1 < mCap[chan]) expect_borrow += 2;
      else expect_borrow += 1;
    end
    if (mB[chan] != 0) $fatal(1, "stalled channel %0d starts with %0d borrowed", chan, mB[chan]);

    forever begin
      next_cycle();
      void'(add_recv(chan));
      void'(add_recv(chan));
      nx_take = 1'b1;
      commit();
      if (unused(chan) == 0) break;
    end
    idle(40);
    if (mB[chan] != expect_borrow || int'(u_dut.limit[chan]) != wrap(limit_start + expect_borrow))
      $fatal(
          1,
          "stalled channel %0d: limit %0d, borrowed %0d, expected %0d more cells from a pool of %0d",
          chan,
          u_dut.limit[chan],
          mB[chan],
          expect_borrow,
          pool_start
      );

    $display("stalled channel %0d borrowed %0d cells from a free pool of %0d", chan, mB[chan],
             pool_start);
    if (bB[chan] != HoldCells || int'(u_dut_b.limit[chan]) != wrap(limit_start_b + HoldCells))
      $fatal(
          1,
          "build B stalled channel %0d: limit %0d, borrowed %0d, expected %0d more cells",
          chan,
          u_dut_b.limit[chan],
          bB[chan],
          HoldCells
      );
    $display("build B stalled channel %0d borrowed %0d cells", chan, bB[chan]);

    // Freed cells stay with the channel below its share, so release records return them
    drain_cells(chan, 1);
    while (mB[chan] > 0) begin
      next_cycle();
      count = (unused(chan) < RelMax) ? unused(chan) : RelMax;
      if (!add_release(chan, count)) $fatal(1, "no credit left to release on %0d", chan);
      nx_take = 1'b1;
      commit();
    end
    idle(40);
    if (mPool != pool_start)
      $fatal(1, "pool_free %0d after the release, was %0d", mPool, pool_start);
  endtask

  task automatic test_pool();
    share_shift = 0;
    shrink_pool(2);
    two_growths(150, 2);
    two_growths(152, 0);

    // One borrowed cell back makes pool_free 1
    next_cycle();
    void'(add_free(64));
    nx_take = 1'b1;
    commit();
    if (mPool != 1) $fatal(1, "pool_free %0d after one return", mPool);
    two_growths(154, 1);

    // Exhausted pool under traffic, then give everything back
    set_traffic(64, 192, 90, 30, 5, 100);
    traffic(3000);
    drain_cells(64, 192);
    idle(300);
  endtask

  task automatic test_share();
    set_traffic(100, 16, 95, 40, 0, 100);
    share_shift = 2;
    traffic(3000);
    share_shift = 1;
    traffic(2000);
    set_traffic(100, 16, 20, 95, 5, 100);
    traffic(2000);
    share_shift = 0;
    drain_cells(100, 16);
    idle(300);
  endtask

  // Initialization while cells are held, the other side freshly reset
  task automatic test_surviving();
    set_traffic(120, 8, 95, 10, 0, 100);
    traffic(1500);
    active = 1'b0;
    repeat (5) begin
      next_cycle();
      void'(add_free(120));
      void'(add_free(121));
      commit();
    end
    next_cycle();
    void'(add_free(122));
    void'(add_free(123));
    nx_init = 1'b1;
    commit();
    for (int c = 120; c < 128; c++)
      if (wrap(mL[c] - mF[c]) != mT[c]) $fatal(1, "surviving rule broken on %0d", c);
    idle(2, 0);
    active = 1'b1;
    idle(600);
    set_traffic(120, 8, 30, 90, 5, 100);
    traffic(2000);
    drain_cells(120, 8);
    idle(300);
  endtask

  // Channel 0 alone in a pool made free by cutting every other reservation
  task automatic test_window_cap();
    active      = 1'b0;
    share_shift = 15;
    for (int c = 0; c < N; c++) begin
      next_cycle();
      tbl_write(TBL_CAP, c, 0);
      commit();
      next_cycle();
      tbl_write(TBL_RESV, c, 0);
      commit();
      idle(mResv[c] + 1, 0);
    end
    do_init();

    // Use up and free every advertised cell, so that each window returns to the pool
    for (int c = 0; c < N; c++) begin
      while (unused(
          c
      ) > 0) begin
        next_cycle();
        void'(add_recv(c));
        void'(add_recv(c));
        nx_take = 1'b1;
        commit();
      end
      drain_cells(c, 1);
    end
    idle(300);
    if (mPool != BufCells) $fatal(1, "pool_free %0d after returning every window", mPool);

    active = 1'b0;
    next_cycle();
    tbl_write(TBL_CAP, 0, 4095);
    commit();
    next_cycle();
    tbl_write(TBL_RESV, 0, 4000);
    commit();
    idle(WindowMax + 2, 0);
    next_cycle();
    tbl_read(TBL_RESV, 0);
    commit();
    share_shift = 0;
    do_init();
    for (int i = 0; i < 20; i++) begin
      next_cycle();
      void'(add_recv(0));
      nx_take = 1'b1;
      commit();
    end
    if (mT[0] != WindowMax || mPool != 1)
      $fatal(1, "window cap test: T=%0d pool_free=%0d", mT[0], mPool);
    drain_cells(0, 1);
    idle(300);
  endtask

  // Two discards, two frees and a release in every cycle, first all on one
  // channel and then each on a channel of its own. The release keeps one
  // credit back for the discards of the next cycle.
  task automatic discard_burst(int disc0, int disc1, int free0, int free1, int rel_chan,
                               int cycles);
    int count;
    repeat (cycles) begin
      next_cycle();
      if (!add_disc(disc0) || !add_disc(disc1))
        $fatal(1, "discard test ran out of credit on %0d or %0d", disc0, disc1);
      if (!add_free(free0) || !add_free(free1))
        $fatal(1, "discard test ran out of cells on %0d or %0d", free0, free1);
      count = unused(rel_chan) - rx_use[rel_chan] - 1;
      if (count > RelMax) count = RelMax;
      if (count < 1 || !add_release(rel_chan, count))
        $fatal(1, "discard test ran out of credit to release on %0d", rel_chan);
      nx_take = 1'b1;
      commit();
    end
  endtask

  task automatic test_discard();
    int first;
    int other;
    int pool_before;
    int count;

    fill(176, 1, 48);
    fill(179, 2, 24);
    idle(300);
    bound_mode = 1'b1;
    discard_burst(176, 176, 176, 176, 176, 20);
    idle(40);
    discard_burst(177, 178, 179, 180, 181, 20);
    idle(40);
    if (waiting != 0) $fatal(1, "%0d channels still waiting after the discard test", waiting);
    bound_mode = 1'b0;

    // A discard in the first slot takes no pool cell from a growing receive
    // in the second
    shrink_pool(1, 192);
    first = fresh_channel(160);
    other = fresh_channel(first + 1);
    pool_before = mPool;
    next_cycle();
    void'(add_disc(other));
    void'(add_recv(first));
    nx_take = 1'b1;
    commit();
    if (pool_before - mPool != 1)
      $fatal(
          1,
          "pool_free %0d: model grew %0d behind a discard, expected 1",
          pool_before,
          pool_before - mPool
      );
    idle(4);

    // Release records hand every borrowed cell back, so later phases start
    // from the pool they had before
    drain_cells(160, 48);
    for (int c = 160; c < 208; c++) begin
      while (mB[c] > 0) begin
        next_cycle();
        count = (unused(c) < RelMax) ? unused(c) : RelMax;
        if (!add_release(c, count)) $fatal(1, "no credit left to release on %0d", c);
        nx_take = 1'b1;
        commit();
      end
    end
    idle(300);
    $display("discard test done at cycle %0d", now);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    string       test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(seed));

    model_reset();
    model_reset_b();
    clear_next();
    now                  = 0;
    active_now           = 0;
    headers              = 0;
    waiting              = 0;
    bound_mode           = 1'b0;
    repeat_mode          = 1'b0;
    repeat_hold          = 1'b0;
    sent_count           = 0;
    sweep_on             = 1'b0;
    worst_credit         = 0;
    worst_bounded        = 0;
    worst_checked_repeat = 0;
    worst_repeat         = 0;
    worst_gap            = 0;
    bound_hits           = 0;
    repeat_hits          = 0;
    sweeps               = 0;
    rdata_valid          = 1'b0;
    exp_rdata            = 0;
    exp_rdata_b          = 0;
    share_shift          = 0;
    active               = 1'b0;
    for (int c = 0; c < N; c++) begin
      wait_start[c]  = -1;
      wait_bound[c]  = 1'b0;
      sent_valid[c]  = 1'b0;
      repeat_wait[c] = 1'b0;
      last_header[c] = 0;
    end

    takes_b      = 0;
    sweep_on_b   = 1'b0;
    sweeps_b     = 0;
    worst_wait_b = 0;
    worst_gap_b  = 0;
    waits_b      = 0;
    for (int c = 0; c < N; c++) begin
      sent_valid_b[c]   = 1'b0;
      change_take_b[c]  = -1;
      change_cycle_b[c] = -1;
      last_take_b[c]    = 0;
    end

    link               = '0;
    ctrl               = '0;
    ctrl.share_shift   = DefShareShift;
    ctrl.release_idle  = DefReleaseIdle;
    ctrl.release_floor = DefReleaseFloor;
    evt                = '0;
    evt_b              = '0;
    peer_nak           = 1'b0;
    hdr_cred_take      = 1'b0;
    hdr_cred_take_b    = 1'b0;
    tbl_req            = '0;

    rst_n              = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Tables and bring-up
    test_tables();
    do_init();
    check_repeats();
    idle(800);
    $display("bring-up done at cycle %0d", now);

    if (test_name == "discard") begin
      test_discard();
      $display("TEST PASSED");
      $finish;
    end else if (test_name != "") begin
      $fatal(1, "unknown test %s", test_name);
    end

    // Bounds from a quiet link
    fill(20, 14, 3);
    test_bound(0);
    test_bound(1);
    test_bound(2);
    fill(40, 24, 6);
    test_requeue();
    fill(0, 8, 10);
    idle(300);
    bound_mode = 1'b1;
    set_traffic(0, 8, 20, 40, 5, 100);
    traffic(3000);
    drain_cells(0, 8);
    idle(40);
    bound_mode = 1'b0;
    $display("bounds done at cycle %0d, %0d bounded credits", now, bound_hits);

    // Back-to-back events of one or two channels, every cycle
    set_traffic(100, 1, 95, 90, 30, 100);
    traffic(1500);
    set_traffic(100, 2, 95, 95, 40, 100);
    traffic(1500);
    drain_cells(100, 2);
    idle(300);
    $display("back-to-back events done at cycle %0d", now);
    test_discard();

    test_stalled_alone(250);
    test_pool();
    $display("pool tests done at cycle %0d", now);
    test_busy(6000);
    $display("busy queue done at cycle %0d", now);

    // A reservation write while active changes nothing
    next_cycle();
    tbl_write(TBL_RESV, 8, 40);
    commit();
    next_cycle();
    tbl_read(TBL_RESV, 8);
    commit();
    idle(2);

    // Random traffic at several take rates
    set_traffic(0, 32, 80, 70, 10, 100);
    nak_permille = 2;
    cap_permille = 5;
    traffic(4000);
    repeat_mode = 1'b0;
    set_traffic(0, 256, 90, 90, 10, 60);
    nak_permille = 2;
    traffic(4000);
    set_traffic(0, 64, 90, 90, 20, 25);
    traffic(4000);
    drain_cells(0, 256);
    check_repeats();
    idle(600);
    $display("random traffic done at cycle %0d", now);

    test_share();
    test_surviving();
    do_retrain(30);
    idle(1200);
    set_traffic(0, 16, 60, 60, 10, 100);
    do_retrain(10);
    traffic(2000);
    drain_cells(0, 16);
    idle(600);
    $display("surviving side and retrain done at cycle %0d", now);

    test_window_cap();

    // Everything sent and repeated at the end. Build B drains a full queue
    // in 128 takes.
    idle(6000);
    for (int c = 0; c < N; c++) begin
      if (!sent_valid[c] || last_sent[c] != mL[c]) $fatal(1, "channel %0d final limit not sent", c);
      if (repeat_wait[c]) $fatal(1, "channel %0d final repeat missing", c);
    end
    for (int c = 0; c < N; c++) begin
      if (!sent_valid_b[c] || last_sent_b[c] != bL[c])
        $fatal(1, "build B channel %0d final limit not sent", c);
    end
    if (sweeps_b == 0 || waits_b < 1000)
      $fatal(1, "build B coverage too thin: %0d sweeps, %0d waits", sweeps_b, waits_b);
    if (sweeps == 0 || bound_hits < 50 || repeat_hits == 0)
      $fatal(
          1,
          "coverage too thin: %0d sweeps, %0d bounded, %0d repeats",
          sweeps,
          bound_hits,
          repeat_hits
      );

    $display("cycles %0d headers %0d sweeps %0d bounded %0d repeats %0d", now, headers, sweeps,
             bound_hits, repeat_hits);
    $display("checked: worst credit %0d cycles, worst repeat %0d cycles", worst_bounded,
             worst_checked_repeat);
    $display(
        "all: worst credit %0d cycles, worst repeat %0d cycles, worst calendar gap %0d headers",
        worst_credit, worst_repeat, worst_gap);
    $display("build B: takes %0d sweeps %0d credits %0d worst wait %0d takes, worst gap %0d takes",
             takes_b, sweeps_b, waits_b, worst_wait_b, worst_gap_b);
    $display("build B: %0d head entries moved to the tail", moves_b);
    $display("build B: %0d receives held, %0d cycles apart from build A", holds_b, split_cycles_b);
    if (holds_b == 0) $fatal(1, "build B never held a receive");
    if (moves_b == 0) $fatal(1, "build B never moved a head entry with a small return");
    $display("TEST PASSED");
    $finish;
  end

endmodule
