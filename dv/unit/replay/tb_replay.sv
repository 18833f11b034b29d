// =============================================================================
// tb_replay.sv : replay unit testbench with a go-back-N peer model
// =============================================================================

module tb_replay;
  import mc_pkg::*;

  localparam mc_cfg_t CFG = CFG_A;
  localparam int SeqBits = CFG.seq_bits;
  localparam int SeqMod = 1 << SeqBits;
  localparam int SeqHalf = SeqMod / 2;
  localparam int Window = CFG.replay_window;
  localparam int StartIdles = 2;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  mc_link_ctl_t link;
  mc_ctrl_t     ctrl;
  logic         pay_valid;
  logic         pay_ready;
  mc_payload_t  pay_data;
  mc_ret_t      ret;
  logic         txf_valid;
  logic         txf_ready;
  mc_txflit_t   txf;
  logic         retrain_req;
  logic         replay_evt;
  logic         limit_evt;

  always #5 clk = ~clk;

  mc_replay #(
      .CFG(CFG)
  ) u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .pay_valid  (pay_valid),
      .pay_ready  (pay_ready),
      .pay_data   (pay_data),
      .ret        (ret),
      .txf_valid  (txf_valid),
      .txf_ready  (txf_ready),
      .txf        (txf),
      .retrain_req(retrain_req),
      .replay_evt (replay_evt),
      .limit_evt  (limit_evt)
  );

  // ===========================================================================
  // Transmitter reference
  // ===========================================================================

  int          m_next;  // N
  int          m_oldest;  // A
  int          m_send;  // next sequence expected on the wire
  int          m_count;  // replays without progress
  int          m_timer;
  int          m_timer_limit;  // REPLAY_TIMER as it stood when the timer started
  mc_payload_t m_store                                                           [SeqMod];
  bit          m_grace;  // flit now in txf was loaded before a go-back
  bit          m_redirect;
  int          m_idles;  // idle flits since the last go-back
  bit          m_started;  // a resent flit went out since the last go-back
  int          m_load_oldest;  // A after the cycle that loaded txf
  int          m_load_next;  // N after the cycle that loaded txf
  bit          exp_replay_evt;
  bit          exp_limit_evt;

  function automatic int seq_dist(int from, int to);
    return (to - from + SeqMod) % SeqMod;
  endfunction

  function automatic int seq_add(int s, int n);
    return (s + n) % SeqMod;
  endfunction

  // ===========================================================================
  // Peer model
  // ===========================================================================

  typedef struct {
    longint due;
    int     seq;
    bit     data;
  } wire_s;

  typedef struct {
    longint due;
    int     ack;
    bit     nak;
  } back_s;

  wire_s  fwd_line                            [$];
  back_s  back_line                           [$];
  int     p_expect;
  int     p_nak;  // 0 none, 1 pending, 2 sent
  int     p_nak_age;
  longint p_accepted;

  // ===========================================================================
  // Knobs and statistics
  // ===========================================================================

  int     delay;
  int     loss_pm;
  int     data_loss_pm;
  int     ret_pct;
  int     bad_ack_pm;
  int     pay_pct;
  int     ready_pct;
  longint cycle;
  longint new_flits;
  longint resent_flits;
  longint goback_count;
  longint bad_acks;
  longint window_full_cycles;
  longint retrains;
  longint expiries;
  longint wraps;
  longint stale_sends;
  longint peer_naks;
  longint peer_dups;
  longint data_sends;

  // ===========================================================================
  // Reset of both sides
  // ===========================================================================

  task automatic model_init();
    m_next        = 0;
    m_oldest      = 0;
    m_send        = 0;
    m_count       = 0;
    m_timer       = 0;
    m_timer_limit = int'(ctrl.replay_timer);
    m_grace       = 0;
    m_redirect    = 0;
    m_idles       = 0;
    m_started     = 1;
    m_load_oldest = 0;
    m_load_next   = 0;
    fwd_line.delete();
    back_line.delete();
    p_expect  = 0;
    p_nak     = 0;
    p_nak_age = 0;
  endtask

  // ===========================================================================
  // Go-back-N start
  // ===========================================================================

  task automatic go_back(int target, bit counted);
    m_send     = target;
    m_redirect = 1;
    m_idles    = 0;
    m_started  = (target == m_next);
    if (target != m_next) begin
      exp_replay_evt = 1;
      goback_count++;
      if (counted) begin
        if (m_count == int'(ctrl.replay_limit)) exp_limit_evt = 1;
        if (m_count <= int'(ctrl.replay_limit)) m_count++;
      end
    end
  endtask

  // Release to v when v lies between A and N
  // An acknowledge that passes the send pointer may cut a replay short, so
  // the next flit is loose as after a go-back.
  function automatic bit take_ack(int v, output bit progress);
    progress = 0;
    if (seq_dist(m_oldest, v) > seq_dist(m_oldest, m_next)) return 0;
    if (v != m_oldest) begin
      if (seq_dist(m_oldest, m_send) < seq_dist(m_oldest, v) && m_send != m_next) begin
        m_redirect = 1;
        m_started  = 0;
        m_idles    = 0;
      end
      progress = 1;
      m_oldest = v;
      m_count  = 0;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Checks on the flit leaving this cycle
  // ===========================================================================

  task automatic check_flit();
    int s = int'(txf.seq);

    // Released flits never enter txf
    if (txf.data && seq_dist(m_load_oldest, s) >= seq_dist(m_load_oldest, m_load_next))
      $fatal(
          1,
          "released flit %0d sent, A %0d N %0d at its load, cycle %0d",
          s,
          m_load_oldest,
          m_load_next,
          cycle
      );

    // A flit released while held in txf goes out once more. It must lie
    // behind A within the window, so the peer discards it as a duplicate.
    if (txf.data && seq_dist(m_oldest, s) >= seq_dist(m_oldest, m_next)) begin
      if (seq_dist(s, m_oldest) > Window)
        $fatal(1, "released flit %0d too far behind A %0d at cycle %0d", s, m_oldest, cycle);
      if (txf.payload != m_store[s]) $fatal(1, "released flit %0d payload wrong", s);
      stale_sends++;
    end

    if (m_grace) begin
      // Loaded before the go-back: any stored flit or an idle flit
      if (txf.data && txf.payload != m_store[s]) $fatal(1, "grace flit %0d payload wrong", s);
      m_grace = 0;
      return;
    end

    // A send pointer passed by an acknowledge may continue or jump to A
    if (seq_dist(m_oldest, m_send) > seq_dist(m_oldest, m_next) && s == m_oldest) m_send = m_oldest;

    if (txf.data) begin
      if (s != m_send) $fatal(1, "data flit %0d, expected %0d at cycle %0d", s, m_send, cycle);
      if (txf.payload != m_store[s]) $fatal(1, "flit %0d payload wrong at cycle %0d", s, cycle);
      if (seq_dist(m_send, m_next) == 0) $fatal(1, "flit %0d was never assigned", s);
      if (!m_started) resent_flits++;
      m_started = 1;
      m_send    = seq_add(m_send, 1);
      m_idles   = 0;
    end else begin
      if (s != m_send) $fatal(1, "idle flit seq %0d, expected %0d at cycle %0d", s, m_send, cycle);
      if (m_send != m_next) begin
        if (m_started) $fatal(1, "idle flit inside a replay at cycle %0d", cycle);
        m_idles++;
        if (m_idles > StartIdles) $fatal(1, "replay slow to start at cycle %0d", cycle);
      end
    end
  endtask

  // ===========================================================================
  // Peer receive and return path
  // ===========================================================================

  task automatic peer_step();
    while (fwd_line.size() != 0 && fwd_line[0].due <= cycle) begin
      wire_s w = fwd_line.pop_front();
      int    ahead = seq_dist(p_expect, w.seq);
      if (w.data && ahead == 0) begin
        p_expect = seq_add(p_expect, 1);
        p_accepted++;
        if (p_nak != 0) p_nak = 0;
      end else if (ahead != 0 && ahead < SeqHalf) begin
        if (p_nak == 0) begin
          p_nak = 1;
          peer_naks++;
        end
      end else if (w.data && ahead >= SeqHalf) begin
        peer_dups++;
      end
    end
    if (p_nak == 2 && ++p_nak_age > 4 * delay + 64) p_nak = 0;
    if ($urandom_range(0, 99) < ret_pct || p_nak == 1) begin
      back_s b;
      b.due = cycle + delay;
      b.ack = p_expect;
      b.nak = (p_nak == 1);
      if (p_nak == 1) begin
        p_nak     = 2;
        p_nak_age = 0;
      end
      if ($urandom_range(0, 999) >= loss_pm) back_line.push_back(b);
    end
  endtask

  // ===========================================================================
  // One cycle, run at the falling edge
  // ===========================================================================

  bit want_init;
  bit want_resume;
  bit pay_ready_taken = 0;
  bit new_due = 0;
  int new_seq;
  bit want_active = 1;

  task automatic step();
    bit          progress;
    bit          nak_goback;
    bit          expire;
    bit          load;
    bit          pay_expect;
    int          outstanding;
    mc_payload_t next_payload;

    @(negedge clk);
    cycle++;

    // Registered outputs
    if (replay_evt != exp_replay_evt)
      $fatal(1, "replay_evt %0d, expected %0d at cycle %0d", replay_evt, exp_replay_evt, cycle);
    if (limit_evt != exp_limit_evt)
      $fatal(1, "limit_evt %0d, expected %0d at cycle %0d", limit_evt, exp_limit_evt, cycle);
    exp_replay_evt = 0;
    exp_limit_evt  = 0;
    if (retrain_req != (link.active && m_count > int'(ctrl.replay_limit)))
      $fatal(1, "retrain_req %0d with %0d replays at cycle %0d", retrain_req, m_count, cycle);
    if (new_due && !(txf.data && int'(txf.seq) == new_seq && txf.payload == m_store[new_seq]))
      $fatal(1, "payload %0d not on txf one cycle after it was taken", new_seq);
    new_due = 0;
    if (m_redirect) m_grace = 1;
    m_redirect = 0;

    // Drive
    link.init = want_init;
    link.resume = want_resume;
    link.active = want_active;
    link.peer_exp = mc_seq_t'(p_expect);
    want_init = 0;
    want_resume = 0;
    if (!pay_valid || pay_ready_taken) begin
      for (int w = 0; w < PayW / 32; w++) next_payload[32*w+:32] = $urandom;
      pay_data  = next_payload;
      pay_valid = $urandom_range(0, 99) < pay_pct;
    end
    pay_ready_taken = 0;
    txf_ready = link.active && !link.init && ($urandom_range(0, 99) < ready_pct);
    ret = '0;
    if (link.active && !link.init && !link.resume) begin
      if (back_line.size() != 0 && back_line[0].due <= cycle) begin
        back_s b = back_line.pop_front();
        ret.valid = 1'b1;
        ret.ack   = mc_seq_t'(b.ack);
        ret.nak   = b.nak;
      end else if ($urandom_range(
              0, 999
          ) < bad_ack_pm && seq_dist(
              m_oldest, m_next
          ) < SeqMod - 1) begin
        int span = seq_dist(m_oldest, m_next);
        ret.valid = 1'b1;
        ret.nak   = 1'($urandom);
        ret.ack   = mc_seq_t'(seq_add(m_oldest, span + 1 + $urandom_range(0, SeqMod - span - 2)));
        bad_acks++;
      end
    end
    #1;

    if (txf_valid != link.active)
      $fatal(1, "txf_valid %0d while active %0d", txf_valid, link.active);

    // Initialization
    if (link.init) begin
      model_init();
      m_grace = 0;
      m_redirect = 1;
      if (pay_ready) $fatal(1, "payload taken during initialization");
      return;
    end

    // Flit leaving now
    load = txf_valid && txf_ready;
    if (load) begin
      check_flit();
      if (txf.data) data_sends++;
      if ($urandom_range(
              0, 999
          ) >= (txf.data ? data_loss_pm : 0) && $urandom_range(
              0, 999
          ) >= loss_pm) begin
        wire_s w;
        w.due  = cycle + delay;
        w.seq  = int'(txf.seq);
        w.data = txf.data;
        fwd_line.push_back(w);
      end
    end

    // Acknowledge and NAK, window judged before this cycle's release
    outstanding = seq_dist(m_oldest, m_next);
    nak_goback = 0;
    progress = 0;
    if (ret.valid) begin
      if (take_ack(int'(ret.ack), progress)) begin
        if (ret.nak) begin
          nak_goback = 1;
          go_back(int'(ret.ack), 1);
        end
      end
    end

    // Resume after a retrain
    if (link.resume) begin
      bit ignore;
      if (take_ack(int'(link.peer_exp), ignore)) go_back(int'(link.peer_exp), 0);
      else go_back(m_oldest, 0);
      m_count = 0;
      // The link is down in this cycle, so the flit held in txf is replaced
      // and the first flit offered must already carry the go-back point
      m_redirect = 0;
    end

    // Replay timer
    expire = link.active && m_oldest != m_next && m_timer >= m_timer_limit &&
        !nak_goback && !progress && !link.resume;
    if (expire) begin
      expiries++;
      go_back(m_oldest, 1);
    end
    if (link.resume || progress || nak_goback || expire || m_oldest == m_next) begin
      m_timer       = 0;
      m_timer_limit = int'(ctrl.replay_timer);
    end else if (link.active) begin
      m_timer++;
    end

    // New payload
    pay_expect = load && !m_redirect && pay_valid && m_send == m_next && outstanding < Window;
    if (outstanding >= Window) window_full_cycles++;
    if (pay_valid && !m_redirect && pay_ready != pay_expect)
      $fatal(1, "pay_ready %0d, expected %0d at cycle %0d", pay_ready, pay_expect, cycle);
    if (pay_valid && pay_ready) begin
      if (outstanding >= Window) $fatal(1, "payload taken with the window full");
      m_store[m_next] = pay_data;
      new_due = !link.init;
      new_seq = m_next;
      m_next = seq_add(m_next, 1);
      if (m_next == 0) wraps++;
      new_flits++;
      pay_ready_taken = 1;
    end

    if (txf_ready) begin
      m_load_oldest = m_oldest;
      m_load_next   = m_next;
    end

    peer_step();
  endtask

  // ===========================================================================
  // Acknowledge during a replay read
  // ===========================================================================

  // Flit 0 is lost, the link retrains and resumes from 0, and an acknowledge
  // of 1 lands while the read of flit 0 is in flight. The acknowledge is not
  // one the peer model would send, so both sides are initialized afterwards.
  task automatic ack_during_read();
    int guard = 0;
    knobs(4, 0, 0, 0, 100, 100);
    while (m_next != 1 && guard < 20) begin
      step();
      guard++;
    end
    if (m_next != 1) $fatal(1, "flit 0 was not taken");
    pay_pct = 0;
    step();

    want_active = 0;
    step();
    fwd_line.delete();
    back_line.delete();
    want_resume = 1;
    step();
    want_active = 1;
    if (p_expect != 0 || m_oldest != 0) $fatal(1, "resume did not start from flit 0");

    back_line.push_back('{due: cycle + 1, ack: 1, nak: 1'b0});
    repeat (4) step();
    if (m_oldest != 1) $fatal(1, "acknowledge during the replay read was not taken");

    want_init = 1;
    step();
  endtask

  // ===========================================================================
  // Retrain with flits in flight
  // ===========================================================================

  // The flits on the wire and the data flit held in txf are lost when the
  // link drops. After the resume the peer must see its own E first, raise no
  // NAK, and the resume must be the only go-back.
  task automatic retrain_in_traffic();
    longint naks_before;
    longint gobacks_before;
    longint accepted_before;
    knobs(20, 0, 50, 0, 100, 100);
    run(300, 0);
    if (!(txf.data && seq_dist(p_expect, int'(txf.seq)) != 0 && fwd_line.size() != 0))
      $fatal(1, "no flit ahead of the peer when the link drops");
    naks_before     = peer_naks;
    gobacks_before  = goback_count;
    accepted_before = p_accepted;
    retrain(10);
    run(400, 0);
    if (peer_naks != naks_before) $fatal(1, "%0d NAKs after the resume", peer_naks - naks_before);
    if (goback_count != gobacks_before + 1)
      $fatal(1, "%0d go-backs after the resume", goback_count - gobacks_before - 1);
    if (p_accepted - accepted_before < 300) $fatal(1, "traffic did not resume");
  endtask

  // ===========================================================================
  // Acknowledge while a resent flit is held
  // ===========================================================================

  // Every flit reaches the peer but no acknowledge returns, so the timer
  // replays from A. The lanes stall with a resent flit held in txf, and an
  // acknowledge of everything arrives. The held flit cannot be withdrawn and
  // goes out exactly once more. The peer sees only duplicates and no NAK.
  task automatic ack_while_stalled();
    int     first;
    int     guard;
    longint gobacks_before;
    longint stale_before;
    longint dups_before;
    longint naks_before;
    longint sends_before;
    knobs(10, 0, 0, 0, 100, 100);
    first = m_next;
    repeat (100) begin
      if (seq_dist(first, m_next) >= 20) break;
      step();
    end
    pay_pct = 0;
    run(40, 0);
    if (p_expect != m_next || m_oldest == m_next) $fatal(1, "peer did not receive every flit");

    gobacks_before = goback_count;
    dups_before    = peer_dups;
    naks_before    = peer_naks;
    sends_before   = data_sends;
    guard          = 0;
    while (goback_count == gobacks_before && guard < 2 * int'(ctrl.replay_timer)) begin
      step();
      guard++;
    end
    if (goback_count == gobacks_before) $fatal(1, "timer replay did not start");
    repeat (4) step();

    ready_pct = 0;
    step();
    if (!(txf.data && seq_dist(m_oldest, int'(txf.seq)) < seq_dist(m_oldest, m_next)))
      $fatal(1, "no resent flit held in txf");
    back_line.push_back('{due: cycle + 1, ack: p_expect, nak: 1'b0});
    repeat (3) step();
    if (m_oldest != m_next) $fatal(1, "acknowledge during the stall was not taken");

    stale_before = stale_sends;
    ready_pct    = 100;
    run(60, 0);
    if (stale_sends - stale_before != 1)
      $fatal(1, "held flit sent %0d times after its release", stale_sends - stale_before);
    if (peer_dups - dups_before != data_sends - sends_before)
      $fatal(1, "a resent flit was not a duplicate at the peer");
    if (peer_naks != naks_before) $fatal(1, "NAK raised by a released flit");
  endtask

  // ===========================================================================
  // Timer register written while the timer runs
  // ===========================================================================

  // A write to REPLAY_TIMER applies from the next start of the timer. Lowered
  // below the running count it must not expire the timer at once, and raised
  // it must not hold back the expiry of the timer already running.
  task automatic timer_write_running();
    int     start_limit;
    int     count_at_write;
    int     guard;
    longint gobacks_before;
    longint written;

    start_limit = int'(ctrl.replay_timer);
    knobs(10, 0, 0, 0, 100, 100);
    repeat (8) step();
    pay_pct = 0;
    guard   = 0;
    while (m_timer < start_limit / 2 && guard < 2 * start_limit) begin
      step();
      guard++;
    end
    if (m_oldest == m_next || m_timer < start_limit / 2)
      $fatal(1, "replay timer not running before the write");

    // Lowered below the running count
    count_at_write    = m_timer;
    gobacks_before    = goback_count;
    written           = cycle;
    ctrl.replay_timer = 16'(start_limit / 5);
    $display("REPLAY_TIMER lowered to %0d at cycle %0d with the timer at %0d of %0d",
             start_limit / 5, cycle, count_at_write, start_limit);
    guard = 0;
    while (goback_count == gobacks_before && guard < 2 * start_limit) begin
      step();
      guard++;
    end
    if (goback_count == gobacks_before) $fatal(1, "timer replay did not start after the write");
    if (cycle - written < longint'(start_limit - count_at_write))
      $fatal(
          1,
          "lowered REPLAY_TIMER expired the running timer after %0d of %0d cycles",
          cycle - written,
          start_limit - count_at_write
      );

    // Raised while the new value runs
    guard = 0;
    while (m_timer < start_limit / 10 && guard < start_limit) begin
      step();
      guard++;
    end
    count_at_write    = m_timer;
    gobacks_before    = goback_count;
    written           = cycle;
    ctrl.replay_timer = 16'(5 * start_limit);
    guard             = 0;
    while (goback_count == gobacks_before && guard < 4 * start_limit) begin
      step();
      guard++;
    end
    if (cycle - written > longint'(start_limit / 5 - count_at_write + 1))
      $fatal(
          1,
          "raised REPLAY_TIMER held the running timer for %0d cycles, expected %0d",
          cycle - written,
          start_limit / 5 - count_at_write + 1
      );

    // Acknowledges restart the timer with the old value
    ctrl.replay_timer = 16'(start_limit);
    knobs(10, 0, 50, 0, 0, 100);
    run(200, 0);
    if (m_oldest != m_next) $fatal(1, "flits outstanding after the timer writes");
  endtask

  // ===========================================================================
  // Retrain or initialization at each cycle of a go-back
  // ===========================================================================

  // One data flit is lost, so the peer NAKs and the unit goes back. The link
  // then drops or is initialized 0 to 11 cycles after the go-back started,
  // which covers the idle flit, the first reads and the resent flits.
  task automatic goback_break_sweep();
    int     guard;
    longint gobacks_before;
    longint sends_before;
    int     broken_in_replay;

    broken_in_replay = 0;
    for (int k = 0; k < 12; k++) begin
      knobs(12, 0, 50, 0, 100, 90);
      run(80, 0);
      gobacks_before = goback_count;
      sends_before   = data_sends;
      data_loss_pm   = 1000;
      guard          = 0;
      while (data_sends == sends_before && guard < 50) begin
        step();
        guard++;
      end
      data_loss_pm = 0;
      guard        = 0;
      while (goback_count == gobacks_before && guard < 200) begin
        step();
        guard++;
      end
      if (goback_count == gobacks_before) $fatal(1, "no go-back after a lost flit, offset %0d", k);
      repeat (k) step();
      if (m_send != m_next) broken_in_replay++;
      if (k % 3 == 2) begin
        want_init = 1;
        step();
      end else begin
        retrain(2 + k % 5);
      end
      run(200, 1);
    end
    $display("go-back sweep: %0d of 12 breaks inside a replay", broken_in_replay);
    if (broken_in_replay < 6)
      $fatal(1, "only %0d of 12 breaks fell inside a replay", broken_in_replay);
  endtask

  // ===========================================================================
  // Build B window
  // ===========================================================================

  localparam int WindowB = CFG_B.replay_window;

  mc_link_ctl_t link_b;
  mc_ctrl_t     ctrl_b;
  mc_ret_t      ret_b;
  logic         pay_valid_b;
  logic         pay_ready_b;
  mc_payload_t  pay_data_b;
  logic         txf_valid_b;
  logic         txf_ready_b;
  mc_txflit_t   txf_b;
  logic         retrain_req_b;
  logic         replay_evt_b;
  logic         limit_evt_b;

  mc_replay #(
      .CFG(CFG_B)
  ) u_replay_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link_b),
      .ctrl       (ctrl_b),
      .pay_valid  (pay_valid_b),
      .pay_ready  (pay_ready_b),
      .pay_data   (pay_data_b),
      .ret        (ret_b),
      .txf_valid  (txf_valid_b),
      .txf_ready  (txf_ready_b),
      .txf        (txf_b),
      .retrain_req(retrain_req_b),
      .replay_evt (replay_evt_b),
      .limit_evt  (limit_evt_b)
  );

  // No acknowledge returns, as when every sideband frame is corrupted, and
  // the timer is too long to expire. Exactly 511 flits go out, then idle
  // flits that name the next sequence. An acknowledge beyond N is ignored,
  // and one of every flit opens the window again.
  task automatic window_build_b();
    int sent = 0;
    int guard;

    ret_b               = '0;
    ctrl_b              = '0;
    ctrl_b.replay_timer = 16'hFFFF;
    ctrl_b.replay_limit = 8'd4;
    pay_valid_b         = 1'b1;
    pay_data_b          = '0;
    txf_ready_b         = 1'b1;
    link_b              = '0;
    link_b.active       = 1'b1;
    link_b.init         = 1'b1;
    @(negedge clk);
    link_b.init = 1'b0;

    // Window fills and stays full
    repeat (3 * WindowB) begin
      @(negedge clk);
      if (!txf_valid_b) $fatal(1, "build B: txf_valid low on an active link");
      if (replay_evt_b) $fatal(1, "build B: go-back-N without a NAK or timer");
      if (txf_b.data) begin
        if (int'(txf_b.seq) != sent)
          $fatal(1, "build B: data flit %0d sent as flit %0d", txf_b.seq, sent);
        sent++;
        if (sent > WindowB) $fatal(1, "build B: flit %0d sent beyond the window", sent);
      end else if (sent == WindowB && int'(txf_b.seq) != WindowB) begin
        $fatal(1, "build B: idle flit names %0d with the window full", txf_b.seq);
      end
    end
    if (sent != WindowB) $fatal(1, "build B: %0d flits sent, window is %0d", sent, WindowB);
    if (pay_ready_b) $fatal(1, "build B: payload accepted with the window full");

    // Acknowledge beyond N
    ret_b.valid = 1'b1;
    ret_b.ack   = mc_seq_t'(WindowB + 100);
    @(negedge clk);
    ret_b.valid = 1'b0;
    repeat (40) begin
      @(negedge clk);
      if (txf_b.data) $fatal(1, "build B: acknowledge beyond N released flits");
    end

    // Acknowledge of every flit
    ret_b.valid = 1'b1;
    ret_b.ack   = mc_seq_t'(WindowB);
    @(negedge clk);
    ret_b.valid = 1'b0;
    guard       = 0;
    while (!txf_b.data && guard < 10) begin
      @(negedge clk);
      guard++;
    end
    if (!txf_b.data || int'(txf_b.seq) != WindowB)
      $fatal(1, "build B: no new flit after the window was released");
    link_b.active = 1'b0;
    pay_valid_b   = 1'b0;
    $display("build B window: %0d flits sent with no acknowledge", sent);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic knobs(int d, int loss, int rets, int bad, int pay, int ready);
    delay      = d;
    loss_pm    = loss;
    ret_pct    = rets;
    bad_ack_pm = bad;
    pay_pct    = pay;
    ready_pct  = ready;
  endtask

  task automatic retrain(int down);
    want_active = 0;
    repeat (down) step();
    fwd_line.delete();
    back_line.delete();
    p_nak = 0;
    want_resume = 1;
    step();
    want_active = 1;
    retrains++;
  endtask

  task automatic run(int cycles, bit retrain_on_limit);
    for (int i = 0; i < cycles; i++) begin
      if (retrain_on_limit && retrain_req) retrain($urandom_range(5, 40));
      else step();
    end
  endtask

  task automatic drain();
    int guard = 0;
    pay_pct = 0;
    loss_pm = 0;
    ret_pct = 50;
    bad_ack_pm = 0;
    ready_pct = 100;
    while (guard < 20000 && (m_oldest != m_next || pay_valid)) begin
      if (retrain_req) retrain(10);
      else step();
      guard++;
    end
    if (m_oldest != m_next) $fatal(1, "flits never acknowledged");
    if (p_expect != m_next) $fatal(1, "peer expects %0d, transmitter at %0d", p_expect, m_next);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    link              = '0;
    ctrl              = '0;
    ctrl.replay_timer = 16'd200;
    ctrl.replay_limit = 8'd4;
    pay_valid         = 1'b0;
    pay_data          = '0;
    ret               = '0;
    txf_ready         = 1'b0;
    exp_replay_evt    = 0;
    exp_limit_evt     = 0;
    model_init();
    knobs(20, 0, 50, 0, 0, 100);
    data_loss_pm = 0;
    want_active  = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    window_build_b();
    repeat (2) step();
    want_active = 1;
    want_init   = 1;
    step();

    ack_during_read();
    retrain_in_traffic();
    ack_while_stalled();
    timer_write_running();
    goback_break_sweep();

    // Clean link, acknowledges only
    knobs(20, 0, 60, 0, 70, 90);
    run(3000, 0);

    // Window full behind a long round trip
    knobs(150, 0, 80, 0, 100, 100);
    run(3000, 0);
    if (window_full_cycles == 0) $fatal(1, "window never filled");

    // Losses, NAKs, invalid acknowledges and timer replays
    knobs(30, 20, 40, 20, 80, 80);
    run(15000, 1);

    // Returns lost entirely until the replay limit forces a retrain
    knobs(30, 1000, 0, 0, 60, 100);
    run(3000, 0);
    if (!retrain_req) $fatal(1, "replay limit did not request a retrain");
    retrain(20);
    knobs(30, 5, 50, 10, 80, 80);
    run(4000, 1);

    // Initialization in mid-traffic
    want_init = 1;
    step();
    knobs(25, 10, 50, 10, 80, 70);
    run(4000, 1);

    // Data flits lost while idle flits pass, so the peer repeats its NAK
    knobs(10, 0, 50, 0, 60, 100);
    data_loss_pm = 1000;
    run(3000, 1);
    data_loss_pm = 0;

    // Sparse traffic, where most acknowledges release every flit
    knobs(20, 0, 60, 10, 3, 100);
    run(4000, 1);

    drain();

    // Nothing may be resent once every flit is acknowledged
    repeat (3 * int'(ctrl.replay_timer)) step();
    if (m_oldest != m_next) $fatal(1, "flits outstanding after the quiet time");
    if (wraps < 2) $fatal(1, "sequence numbers wrapped only %0d times", wraps);
    if (expiries == 0 || goback_count == 0 || bad_acks == 0)
      $fatal(1, "replay paths not exercised");
    $display(
        "new %0d, replays with a resent flit %0d, go-backs %0d, timer expiries %0d, invalid acks %0d",
        new_flits, resent_flits, goback_count, expiries, bad_acks);
    $display("window full cycles %0d, retrains %0d, sequence wraps %0d", window_full_cycles,
             retrains, wraps);
    $display("released flits sent again %0d, peer duplicates %0d, peer NAKs %0d", stale_sends,
             peer_dups, peer_naks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
