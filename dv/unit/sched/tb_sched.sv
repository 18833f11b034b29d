// =============================================================================
// tb_sched.sv : scheduler testbench with a reference pick model
// =============================================================================

module tb_sched;
  import mc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam mc_cfg_t CFG = CFG_A;
  localparam int N = CFG.channels;
  localparam int Depth = CFG.pack_queue_depth;
  localparam int Modulus = 1 << CFG.cred_bits;
  localparam int StepMax = (1 << (CFG.cred_bits - 1)) - 1;
  localparam int Charge = CellBytes + RecHdrBytes;
  localparam int QuantumMin = 68;
  localparam int MaskDepth = 4;
  localparam int ReleaseIdle = 200;
  localparam int ReleaseFloor = 3;
  localparam int PeerWindow = 300;
  localparam int StagedMax = 48;
  localparam int ProbeChan = 40;
  localparam int ProbeGap = 23;
  localparam int HoldMax = 4;
  localparam int LatWaitMax = 2;
  localparam int SoloChan = 60;
  localparam int WatchdogCycles = 200_000;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  mc_link_ctl_t           link;
  mc_ctrl_t               ctrl;
  logic                   stage_valid;
  mc_chan_t               stage_chan;
  logic                   stage_two;
  logic           [N-1:0] head_lat;
  logic           [N-1:0] head_two_ok;
  logic                   byp_valid;
  mc_bypass_req_t         byp_req;
  logic                   byp_gnt;
  logic                   grant_valid;
  mc_grant_t              grant;
  logic           [  1:0] lat_pop;
  logic           [  1:0] bulk_pop;
  logic           [N-1:0] bulk_busy;
  mc_ret_t                ret;
  mc_tbl_req_t            tbl_req;
  logic           [ 15:0] tbl_rdata;

  mc_sched #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .stage_valid(stage_valid),
      .stage_chan (stage_chan),
      .stage_two  (stage_two),
      .head_lat   (head_lat),
      .head_two_ok(head_two_ok),
      .byp_valid  (byp_valid),
      .byp_req    (byp_req),
      .byp_gnt    (byp_gnt),
      .grant_valid(grant_valid),
      .grant      (grant),
      .lat_pop    (lat_pop),
      .bulk_pop   (bulk_pop),
      .bulk_busy  (bulk_busy),
      .ret        (ret),
      .tbl_req    (tbl_req),
      .tbl_rdata  (tbl_rdata)
  );

  always #5 clk = ~clk;

  // Cycle watchdog, far above the length of a passing run
  int watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_count > WatchdogCycles) $fatal(1, "watchdog: no finish in %0d cycles", WatchdogCycles);
  end

  function automatic int g_chan();
    return int'(grant.chan);
  endfunction
  function automatic bit g_two();
    return grant.two;
  endfunction
  function automatic bit g_lat();
    return grant.lat;
  endfunction
  function automatic bit g_rel();
    return grant.rel;
  endfunction
  function automatic int g_rel_m1();
    return int'(grant.rel_m1);
  endfunction

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  int m_count       [        N];
  int m_limit       [        N];
  int m_used        [        N];
  int m_avail       [        N];
  int m_deficit     [        N];
  int m_quantum     [        N];
  bit m_hist        [MaskDepth] [N];
  int m_incr_chan   [        2];
  int m_incr_step   [        2];
  bit m_incr_ok     [        2];
  int m_lat_cred;
  int m_bulk_cred;
  int m_lat_ptr;
  int m_bulk_ptr;
  bit m_gv;
  bit m_gv_prev;
  int m_lat_wait;
  bit m_exp_valid;
  int m_exp_chan;
  bit m_exp_two;
  bit m_exp_lat;
  bit m_rel_allowed;
  int m_idle        [        N];
  int m_idle_prev   [        N];

  // ===========================================================================
  // Stimulus state
  // ===========================================================================

  typedef struct {
    int chan;
    int seq;
    bit lat;
  } rec_t;

  rec_t staged_q[N][$];
  rec_t lat_q[$];
  rec_t bulk_q[$];
  rec_t pipe[int][$];
  int next_seq[N];
  int last_pop_seq[N];
  int peer_limit[N];
  int peer_sent[N];
  int consumed[N];
  int granted_recs[N];
  int granted_grants[N];
  int released[N];
  int cycle;
  int seed;
  int errors;
  int phase;
  int active_set[$];
  bit allow_lat;
  bit allow_bypass;
  bit stage_on;
  bit credit_on;
  bit stale_on;
  int lat_grants;
  int bulk_grants;
  int byp_grants;
  int rel_grants;
  int stale_sent;
  bit post_init;
  bit ret_manual;
  bit held_valid;
  bit held_now;
  mc_bypass_req_t held_req;
  int held_cycles;
  int probe_timer;
  int probes_sent;
  int probes_granted;
  int lat_wait_hist[LatWaitMax+1];

  // Events that meet on one channel in one cycle, counted by the model
  int cov_accept_grant;
  int cov_pending_grant;
  int cov_back_to_back;
  int cov_limit_wrap;
  bit prev_fire;
  int prev_pick;

  function automatic int md(int value);
    return ((value % Modulus) + Modulus) % Modulus;
  endfunction

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ===========================================================================
  // Model: reset state
  // ===========================================================================

  task automatic model_clear_link();
    for (int c = 0; c < N; c++) begin
      m_limit[c]   = 0;
      m_used[c]    = 0;
      m_avail[c]   = 0;
      m_deficit[c] = 0;
      for (int d = 0; d < MaskDepth; d++) m_hist[d][c] = 1'b0;
    end
    for (int k = 0; k < 2; k++) m_incr_ok[k] = 1'b0;
    m_lat_cred  = Depth;
    m_bulk_cred = Depth;
    m_lat_ptr   = 0;
    m_bulk_ptr  = 0;
    m_gv        = 1'b0;
    m_gv_prev   = 1'b0;
    m_lat_wait  = 0;
  endtask

  // ===========================================================================
  // Model: one clock edge
  // ===========================================================================

  task automatic model_edge();
    bit enable;
    bit masked[N];
    bit lat_eff[N];
    bit lat_cand[N];
    bit bulk_cand[N];
    bit pair[N];
    bit has_lat;
    bit has_bulk;
    bit has_pos;
    bit refill;
    int pick;
    bit pick_lat;
    bit pick_two;
    bit byp_ok;
    bit byp_elig;
    bit fire;
    int bc;
    int n;
    int new_hist[N];
    int next_incr_chan[2];
    int next_incr_step[2];
    bit next_incr_ok[2];

    // Release decided at the previous edge shows on the grant now
    if (grant_valid && g_rel()) begin
      bc = g_chan();
      n  = g_rel_m1() + 1;
      if (m_exp_valid) fail("release grant where a data grant was due");
      if (!m_rel_allowed) fail("release grant in a cycle that had a data request or no room");
      if (m_idle_prev[bc] < ReleaseIdle - 1)
        fail($sformatf("release of channel %0d idle only %0d cycles", bc, m_idle_prev[bc]));
      if (n > m_avail[bc] - ReleaseFloor)
        fail($sformatf("release of %0d leaves channel %0d below floor (A=%0d)", n, bc, m_avail[bc]
             ));
      if (g_rel_m1() >= 31) fail("release record length 32");
      m_avail[bc] -= n;
      m_used[bc] += n;
      m_bulk_cred -= 1;
      m_hist[0][bc] = 1'b1;
      m_gv = 1'b1;
      released[bc] += n;
      consumed[bc] += n;
      rel_grants++;
    end else if (grant_valid != m_exp_valid) begin
      fail($sformatf("grant_valid %0b, model expects %0b", grant_valid, m_exp_valid));
    end else if (grant_valid) begin
      if (g_chan() != m_exp_chan || g_two() != m_exp_two || g_lat() != m_exp_lat)
        fail($sformatf(
             "grant chan %0d two %0b lat %0b, model expects chan %0d two %0b lat %0b",
             g_chan(),
             g_two(),
             g_lat(),
             m_exp_chan,
             m_exp_two,
             m_exp_lat
             ));
    end

    enable = link.active && !link.init;

    // Queue places freed by this cycle's pops count at once
    m_lat_cred += int'(lat_pop);
    m_bulk_cred += int'(bulk_pop);
    if (m_lat_cred > Depth || m_bulk_cred > Depth)
      fail($sformatf("queue credits %0d and %0d above the depth", m_lat_cred, m_bulk_cred));

    // Eligibility
    for (int c = 0; c < N; c++) begin
      masked[c] = bulk_busy[c];
      for (int d = 0; d < MaskDepth; d++) if (m_hist[d][c]) masked[c] = 1'b1;
      lat_eff[c] = head_lat[c] && !masked[c];
      lat_cand[c] = enable && m_count[c] > 0 && m_avail[c] > 0 && lat_eff[c] && m_lat_cred >= 1;
      bulk_cand[c] = enable && m_count[c] > 0 && m_avail[c] > 0 && !lat_eff[c] && m_bulk_cred >= 1;
      pair[c] = m_count[c] >= 2 && m_avail[c] >= 2 && head_two_ok[c] &&
          (lat_eff[c] ? m_lat_cred >= 2 : m_bulk_cred >= 2);
    end

    // Latency first, round robin after the last latency grant
    pick = -1;
    has_lat = 1'b0;
    has_bulk = 1'b0;
    has_pos = 1'b0;
    refill = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (lat_cand[(m_lat_ptr+i)%N] && pick < 0) pick = (m_lat_ptr + i) % N;
      if (lat_cand[i]) has_lat = 1'b1;
      if (bulk_cand[i]) has_bulk = 1'b1;
      if (bulk_cand[i] && m_deficit[i] > 0) has_pos = 1'b1;
    end
    pick_lat = has_lat;
    if (!has_lat && has_bulk) begin
      refill = !has_pos;
      for (int i = 0; i < N; i++) begin
        bc = (m_bulk_ptr + i) % N;
        if (pick < 0 && bulk_cand[bc] && (refill || m_deficit[bc] > 0)) pick = bc;
      end
    end
    pick_two = pick >= 0 && pair[pick];

    // Bypass: a latency beat yields only to waiting latency records, a bulk beat
    // to any waiting record. An eligible beat stops picks and releases, and is
    // granted once no grant was issued in this or the previous cycle.
    bc = int'(byp_req.chan);
    byp_elig = byp_valid && enable && !masked[bc] &&
        (byp_req.lat ? !has_lat : !(has_lat || has_bulk)) &&
        (byp_req.two ? m_avail[bc] >= 2 : m_avail[bc] >= 1) &&
        (byp_req.lat ? (byp_req.two ? m_lat_cred >= 2 : m_lat_cred >= 1) :
                       (byp_req.two ? m_bulk_cred >= 2 : m_bulk_cred >= 1));
    byp_ok = byp_elig && !m_gv && !m_gv_prev;
    if (byp_gnt !== byp_ok)
      fail($sformatf("byp_gnt %0b, model expects %0b (chan %0d)", byp_gnt, byp_ok, bc));
    fire = pick >= 0 && !byp_elig;
    m_rel_allowed = enable && pick < 0 && !byp_elig && m_bulk_cred >= 1;

    // Latency bypass bound, judged on the unit's own answer
    if (byp_elig && byp_req.lat && byp_gnt) begin
      lat_wait_hist[m_lat_wait]++;
      m_lat_wait = 0;
    end else if (byp_elig && byp_req.lat) begin
      m_lat_wait++;
      if (m_lat_wait > LatWaitMax) begin
        fail($sformatf("latency bypass of channel %0d refused %0d cycles in a row", bc, m_lat_wait
             ));
        m_lat_wait = LatWaitMax;
      end
    end else begin
      m_lat_wait = 0;
    end
    for (int c = 0; c < N; c++) m_idle_prev[c] = m_idle[c];

    // Limit acceptance, the second update after the first
    for (int k = 0; k < 2; k++) begin
      next_incr_ok[k]   = 1'b0;
      next_incr_chan[k] = 0;
      next_incr_step[k] = 0;
    end
    if (!link.init) begin
      for (int k = 0; k < 2; k++) begin
        if (ret.valid && ret.cred_valid[k]) begin
          int ch;
          int step;
          ch   = int'(ret.cred[k].chan);
          step = md(int'(ret.cred[k].limit) - m_limit[ch]);
          if (step >= 1 && step <= StepMax) begin
            m_limit[ch] = int'(ret.cred[k].limit);
            next_incr_ok[k] = 1'b1;
            next_incr_chan[k] = ch;
            next_incr_step[k] = step;
          end
        end
      end
    end

    // Coincidences the directed phase must reach
    if (fire) begin
      for (int k = 0; k < 2; k++) begin
        if (next_incr_ok[k] && next_incr_chan[k] == pick) cov_accept_grant++;
        if (m_incr_ok[k] && m_incr_chan[k] == pick) cov_pending_grant++;
      end
      if (prev_fire && prev_pick == pick) cov_back_to_back++;
    end
    for (int k = 0; k < 2; k++)
    if (next_incr_ok[k] && int'(ret.cred[k].limit) < next_incr_step[k]) cov_limit_wrap++;
    prev_fire = fire && !link.init;
    prev_pick = pick;

    // Per-channel updates
    for (int c = 0; c < N; c++) new_hist[c] = 0;
    for (int c = 0; c < N; c++) begin
      for (int k = 0; k < 2; k++)
      if (m_incr_ok[k] && m_incr_chan[k] == c) m_avail[c] += m_incr_step[k];
    end

    if (fire) begin
      n = pick_two ? 2 : 1;
      m_avail[pick] -= n;
      m_used[pick] += n;
      m_count[pick] -= n;
      if (pick_lat) begin
        m_lat_cred -= n;
        m_lat_ptr = (pick + 1) % N;
      end else begin
        m_bulk_cred -= n;
        m_bulk_ptr = pick;
        new_hist[pick] = 1;
      end
    end
    if (byp_ok) begin
      n = byp_req.two ? 2 : 1;
      m_avail[bc] -= n;
      m_used[bc] += n;
      consumed[bc] += n;
      byp_grants++;
      if (byp_req.lat) m_lat_cred -= n;
      else begin
        m_bulk_cred -= n;
        new_hist[bc] = 1;
      end
    end

    // Deficits: refill every requesting bulk channel, then charge the grant
    for (int c = 0; c < N; c++) begin
      int before_count;
      before_count = m_count[c] + ((fire && pick == c) ? (pick_two ? 2 : 1) : 0);
      if (before_count == 0) m_deficit[c] = 0;
      else begin
        if (fire && !pick_lat && refill && bulk_cand[c]) m_deficit[c] += m_quantum[c];
        if (fire && !pick_lat && pick == c) m_deficit[c] -= (pick_two ? 2 : 1) * Charge;
      end
    end

    for (int d = MaskDepth - 1; d > 0; d--)
      for (int c = 0; c < N; c++) m_hist[d][c] = m_hist[d-1][c];
    for (int c = 0; c < N; c++) m_hist[0][c] = new_hist[c] != 0;

    if (stage_valid) m_count[int'(stage_chan)] += stage_two ? 2 : 1;
    for (int k = 0; k < 2; k++) begin
      m_incr_ok[k]   = next_incr_ok[k];
      m_incr_chan[k] = next_incr_chan[k];
      m_incr_step[k] = next_incr_step[k];
    end
    if (next_incr_ok[0] && next_incr_ok[1] && next_incr_chan[0] == next_incr_chan[1]) begin
      m_incr_step[0] += m_incr_step[1];
      m_incr_ok[1] = 1'b0;
    end

    // Idle time as the release rule sees it
    for (int c = 0; c < N; c++) begin
      if (m_count[c] > 0 || (stage_valid && int'(stage_chan) == c) ||
          (fire && pick == c) || (byp_ok && bc == c))
        m_idle[c] = 0;
      else m_idle[c]++;
    end

    m_gv_prev = m_gv && !link.init;
    m_gv = fire;
    m_exp_valid = fire;
    m_exp_chan = pick;
    m_exp_two = fire && pick_two;
    m_exp_lat = fire && pick_lat;

    if (link.init) model_clear_link();
  endtask

  // ===========================================================================
  // Record flow: grants into the pack queues, pops, order check
  // ===========================================================================

  task automatic flow_edge();
    rec_t r;
    int   n;
    int   ch;

    // Records presented on rec_out during this cycle enter the queues
    if (pipe.exists(cycle)) begin
      foreach (pipe[cycle][i]) begin
        if (pipe[cycle][i].lat) lat_q.push_back(pipe[cycle][i]);
        else bulk_q.push_back(pipe[cycle][i]);
      end
      pipe.delete(cycle);
    end
    if (lat_q.size() > Depth) fail($sformatf("latency queue overflow %0d", lat_q.size()));
    if (bulk_q.size() > Depth) fail($sformatf("bulk queue overflow %0d", bulk_q.size()));

    // Data grant seen this cycle reaches rec_out two cycles later
    if (grant_valid && !g_rel()) begin
      ch = g_chan();
      n  = g_two() ? 2 : 1;
      if (!link.init) consumed[ch] += n;
      granted_recs[ch] += n;
      granted_grants[ch]++;
      if (g_lat()) lat_grants++;
      else bulk_grants++;
      for (int i = 0; i < n; i++) begin
        if (staged_q[ch].size() == 0) begin
          fail($sformatf("grant of channel %0d with nothing staged", ch));
          break;
        end
        r = staged_q[ch].pop_front();
        r.lat = g_lat();
        if (!link.init) pipe[cycle+2].push_back(r);
      end
    end else if (grant_valid && g_rel() && !link.init) begin
      r.chan = g_chan();
      r.seq  = -1;
      r.lat  = 1'b0;
      pipe[cycle+2].push_back(r);
    end

    if (byp_valid && byp_gnt) begin
      ch = int'(byp_req.chan);
      for (int i = 0; i < (byp_req.two ? 2 : 1); i++) begin
        r.chan = ch;
        r.seq  = next_seq[ch]++;
        r.lat  = byp_req.lat;
        pipe[cycle+1].push_back(r);
      end
    end

    // Honest peer: never more than its window beyond the consumed count
    for (int c = 0; c < N; c++) begin
      if (consumed[c] > peer_limit[c])
        fail($sformatf("channel %0d consumed %0d beyond limit %0d", c, consumed[c], peer_limit[c]));
    end
  endtask

  task automatic pop_records();
    int   budget;
    int   lp;
    int   bp;
    rec_t r;
    budget = $urandom_range(0, 2);
    if (phase == 2 || phase == 3) budget = 1;
    if (phase == 7) budget = $urandom_range(1, 2);
    if (phase == 8) budget = 2;
    lp = 0;
    bp = 0;
    while (budget > 0 && lat_q.size() > 0) begin
      r = lat_q.pop_front();
      check_order(r);
      lp++;
      budget--;
    end
    while (budget > 0 && bulk_q.size() > 0) begin
      r = bulk_q.pop_front();
      check_order(r);
      bp++;
      budget--;
    end
    lat_pop  = 2'(lp);
    bulk_pop = 2'(bp);
  endtask

  task automatic check_order(rec_t r);
    if (r.seq < 0) return;
    if (!post_init && r.seq != last_pop_seq[r.chan] + 1)
      fail($sformatf("channel %0d record %0d follows %0d", r.chan, r.seq, last_pop_seq[r.chan]));
    if (post_init && r.seq <= last_pop_seq[r.chan])
      fail($sformatf("channel %0d record %0d follows %0d", r.chan, r.seq, last_pop_seq[r.chan]));
    last_pop_seq[r.chan] = r.seq;
  endtask

  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================

  task automatic drive();
    int   ch;
    int   ch2;
    rec_t r;

    // Pack side
    bulk_busy = '0;
    foreach (bulk_q[i]) bulk_busy[bulk_q[i].chan] = 1'b1;
    if (pipe.exists(cycle))
      foreach (pipe[cycle][i]) if (!pipe[cycle][i].lat) bulk_busy[pipe[cycle][i].chan] = 1'b1;
    pop_records();

    // Stage events
    stage_valid = 1'b0;
    stage_chan  = '0;
    stage_two   = 1'b0;
    if (stage_on && $urandom_range(0, 99) < (phase == 1 ? 60 : 95)) begin
      ch = active_set[$urandom_range(0, active_set.size()-1)];
      // Keep every channel backlogged while shares are measured
      if (phase == 7) ch = active_set[$urandom_range(1, active_set.size()-1)];
      if (phase == 2 || phase == 3 || phase == 7 || phase == 9)
        foreach (active_set[i])
        if (active_set[i] != ProbeChan || phase != 7)
          if (staged_q[active_set[i]].size() < staged_q[ch].size()) ch = active_set[i];
      if (staged_q[ch].size() + 2 <= StagedMax) begin
        stage_valid = 1'b1;
        stage_chan  = mc_chan_t'(ch);
        stage_two   = $urandom_range(0, 1);
        for (int i = 0; i < (stage_two ? 2 : 1); i++) begin
          r.chan = ch;
          r.seq  = next_seq[ch]++;
          r.lat  = allow_lat && (phase == 3 || $urandom_range(0, 3) == 0);
          staged_q[ch].push_back(r);
        end
      end
    end

    for (int c = 0; c < N; c++) begin
      head_lat[c] = staged_q[c].size() > 0 && staged_q[c][0].lat;
      if ($urandom_range(0, 15) == 0) head_two_ok[c] = $urandom_range(0, 3) != 0;
    end

    // Bypass for an empty channel, a refused latency beat may be kept
    byp_valid = 1'b0;
    byp_req   = '0;
    held_now  = 1'b0;
    if (held_valid) begin
      ch = int'(held_req.chan);
      if (staged_q[ch].size() == 0 && !(stage_valid && int'(stage_chan) == ch)) begin
        byp_valid = 1'b1;
        byp_req   = held_req;
        held_now  = 1'b1;
      end
    end else if (phase == 7) begin
      if (probe_timer > 0) probe_timer--;
      else begin
        byp_valid    = 1'b1;
        byp_req.chan = mc_chan_t'(ProbeChan);
        byp_req.two  = 1'b1;
        byp_req.lat  = 1'b1;
        probe_timer  = ProbeGap + $urandom_range(0, 7);
        probes_sent++;
      end
    end else if (allow_bypass && $urandom_range(0, 99) < 20) begin
      ch = active_set[$urandom_range(0, active_set.size()-1)];
      if (staged_q[ch].size() == 0 && !(stage_valid && int'(stage_chan) == ch)) begin
        byp_valid    = 1'b1;
        byp_req.chan = mc_chan_t'(ch);
        byp_req.two  = $urandom_range(0, 1);
        byp_req.lat  = allow_lat && $urandom_range(0, 1);
      end
    end

    // Peer credit: raise limits, send current, stale and repeated updates
    if (credit_on) begin
      for (int i = 0; i < 2; i++) begin
        ch = active_set[$urandom_range(0, active_set.size()-1)];
        if (peer_limit[ch] - consumed[ch] < PeerWindow - 40)
          peer_limit[ch] += $urandom_range(1, 40);
      end
    end
    ret = '0;
    if (!ret_manual && $urandom_range(0, 99) < 70) begin
      ret.valid = 1'b1;
      for (int k = 0; k < 2; k++) begin
        int value;
        int pick;
        if (k == 1 && $urandom_range(0, 3) == 0) ch = ch2;
        else ch = active_set[$urandom_range(0, active_set.size()-1)];
        ch2   = ch;
        pick  = $urandom_range(0, 9);
        value = peer_limit[ch];
        if (stale_on && pick < 2) begin
          value = peer_limit[ch] - $urandom_range(1, 64);
          if (value < 0) value = 0;
          stale_sent++;
        end else if (stale_on && pick == 2) begin
          value = peer_sent[ch];
          stale_sent++;
        end
        if (value > peer_sent[ch]) peer_sent[ch] = value;
        ret.cred_valid[k] = $urandom_range(0, 7) != 0;
        ret.cred[k].chan  = mc_chan_t'(ch);
        ret.cred[k].limit = mc_limit_t'(md(value));
      end
    end
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      model_edge();
      flow_edge();
      if (byp_valid && byp_gnt && phase == 7 && int'(byp_req.chan) == ProbeChan) probes_granted++;
      held_cycles = held_now ? held_cycles + 1 : 0;
      held_valid = byp_valid && byp_req.lat && !byp_gnt && held_cycles < HoldMax && !link.init;
      held_req = byp_req;
      if (link.init) begin
        lat_q.delete();
        bulk_q.delete();
        pipe.delete();
        post_init = 1'b1;
      end
    end
    cycle++;
  end

  task automatic run_cycles(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
    end
  endtask

  task automatic link_init();
    @(negedge clk);
    drive();
    link.active = 1'b0;
    repeat (5) begin
      @(negedge clk);
      drive();
    end
    link.init = 1'b1;
    for (int c = 0; c < N; c++) begin
      peer_limit[c] = 0;
      peer_sent[c]  = 0;
      consumed[c]   = 0;
    end
    @(negedge clk);
    link.init   = 1'b0;
    link.active = 1'b1;
    drive();
  endtask

  // link.init with link.active held high, so that the pulse meets grants,
  // bypasses, releases and pops already under way. The peer restarts its
  // limits after the edge of the pulse, because a release granted in the
  // cycle before is consumed at that edge.
  task automatic link_init_live();
    @(negedge clk);
    drive();
    link.init = 1'b1;
    @(negedge clk);
    link.init = 1'b0;
    for (int c = 0; c < N; c++) begin
      peer_limit[c] = 0;
      peer_sent[c]  = 0;
      consumed[c]   = 0;
    end
    drive();
  endtask

  task automatic set_quantum(int ch, int bytes);
    @(negedge clk);
    drive();
    tbl_req = '0;
    tbl_req.wr = 1'b1;
    tbl_req.tbl = TBL_QUANTUM;
    tbl_req.chan = mc_chan_t'(ch);
    tbl_req.wdata = 16'(bytes);

    // The model takes the new quantum only after the edge that writes it
    @(negedge clk);
    m_quantum[ch] = bytes < QuantumMin ? QuantumMin : bytes;
    drive();
    tbl_req = '0;
    tbl_req.rd = 1'b1;
    tbl_req.tbl = TBL_QUANTUM;
    tbl_req.chan = mc_chan_t'(ch);
    @(negedge clk);
    drive();
    tbl_req = '0;
    @(posedge clk);
    if (tbl_rdata != 16'(m_quantum[ch]))
      fail($sformatf("quantum readback %0d, wrote %0d, expected %0d", tbl_rdata, bytes,
                     m_quantum[ch]));
  endtask

  int start_recs[N];

  // One ret beat with up to two updates, a negative channel leaves a slot empty
  task automatic send_pair(int ch0, int lim0, int ch1, int lim1);
    @(negedge clk);
    drive();
    ret = '0;
    ret.valid = 1'b1;
    if (ch0 >= 0) begin
      ret.cred_valid[0] = 1'b1;
      ret.cred[0].chan  = mc_chan_t'(ch0);
      ret.cred[0].limit = mc_limit_t'(md(lim0));
    end
    if (ch1 >= 0) begin
      ret.cred_valid[1] = 1'b1;
      ret.cred[1].chan  = mc_chan_t'(ch1);
      ret.cred[1].limit = mc_limit_t'(md(lim1));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    post_init = 1'b0;
    ret_manual = 1'b0;
    held_valid = 1'b0;
    held_now = 1'b0;
    held_req = '0;
    held_cycles = 0;
    probe_timer = 0;
    probes_sent = 0;
    probes_granted = 0;
    for (int i = 0; i <= LatWaitMax; i++) lat_wait_hist[i] = 0;
    cov_accept_grant = 0;
    cov_pending_grant = 0;
    cov_back_to_back = 0;
    cov_limit_wrap = 0;
    prev_fire = 1'b0;
    prev_pick = -1;
    link = '0;
    ctrl = '0;
    ctrl.release_idle = 16'(ReleaseIdle);
    ctrl.release_floor = 12'(ReleaseFloor);
    tbl_req = '0;
    ret = '0;
    stage_valid = 1'b0;
    stage_chan = '0;
    stage_two = 1'b0;
    head_lat = '0;
    head_two_ok = '1;
    byp_valid = 1'b0;
    byp_req = '0;
    lat_pop = '0;
    bulk_pop = '0;
    bulk_busy = '0;
    for (int c = 0; c < N; c++) begin
      m_count[c] = 0;
      m_quantum[c] = int'(DefQuantumBytes);
      m_idle[c] = 0;
      next_seq[c] = 0;
      last_pop_seq[c] = -1;
      peer_limit[c] = 0;
      peer_sent[c] = 0;
      consumed[c] = 0;
      granted_recs[c] = 0;
      granted_grants[c] = 0;
      released[c] = 0;
    end
    model_clear_link();
    m_exp_valid = 1'b0;
    m_rel_allowed = 1'b0;
    phase = 0;
    active_set = '{0, 1, 2, 3, 127, 200, 254, 255};
    allow_lat = 1'b1;
    allow_bypass = 1'b1;
    stage_on = 1'b0;
    credit_on = 1'b0;
    stale_on = 1'b1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    link_init();

    // Mixed random traffic with bypass, stale updates and releases
    phase = 1;
    stage_on = 1'b1;
    credit_on = 1'b1;
    run_cycles(12000);
    $display("phase 1: lat %0d bulk %0d bypass %0d release %0d stale updates %0d", lat_grants,
             bulk_grants, byp_grants, rel_grants, stale_sent);
    if (lat_grants == 0 || bulk_grants == 0 || byp_grants == 0)
      fail("phase 1 did not exercise every grant kind");

    // DRR shares over four backlogged bulk channels
    phase = 2;
    allow_lat = 1'b0;
    allow_bypass = 1'b0;
    active_set = '{10, 11, 12, 13};
    set_quantum(10, 256);
    set_quantum(11, 512);
    set_quantum(12, 1024);
    set_quantum(13, 768);
    run_cycles(1000);
    for (int c = 0; c < N; c++) start_recs[c] = granted_recs[c];
    run_cycles(16000);
    begin
      real total;
      real share;
      real expect_share;
      total = 0;
      for (int c = 10; c <= 13; c++) total += granted_recs[c] - start_recs[c];
      for (int c = 10; c <= 13; c++) begin
        share = (granted_recs[c] - start_recs[c]) / total;
        expect_share = real'(m_quantum[c]) / 2560.0;
        $display("DRR channel %0d quantum %0d share %0.4f expected %0.4f", c, m_quantum[c], share,
                 expect_share);
        if (share < expect_share - 0.02 || share > expect_share + 0.02)
          fail("DRR share outside 0.02 of its quantum share");
      end
      if (peer_limit[12] < Modulus) fail("credit counters did not wrap");
    end

    // Round robin among backlogged latency channels
    phase = 3;
    allow_lat = 1'b1;
    active_set = '{20, 21, 22, 23};
    run_cycles(500);
    for (int c = 0; c < N; c++) start_recs[c] = granted_grants[c];
    run_cycles(6000);
    begin
      int lo;
      int hi;
      lo = 1 << 30;
      hi = 0;
      for (int c = 20; c <= 23; c++) begin
        int got;
        got = granted_grants[c] - start_recs[c];
        $display("RR channel %0d grants %0d", c, got);
        if (got < lo) lo = got;
        if (got > hi) hi = got;
      end
      if (hi - lo > hi / 50 + 2) fail("latency round robin unfair by more than 2%");
    end

    // Releases from channels gone idle
    phase = 4;
    stage_on = 1'b0;
    credit_on = 1'b0;
    stale_on = 1'b0;
    active_set = '{0, 1, 2, 3, 127, 200, 254, 255, 10, 11, 12, 13, 20, 21, 22, 23};
    begin
      int rel_before;
      rel_before = rel_grants;
      run_cycles(4 * ReleaseIdle + 2 * N + 200);
      $display("phase 4: release grants %0d", rel_grants - rel_before);
      if (rel_grants == rel_before) fail("no release after idle");
      foreach (active_set[i]) begin
        int c;
        c = active_set[i];
        if (m_avail[c] > ReleaseFloor)
          fail($sformatf("channel %0d still holds %0d credits after idle", c, m_avail[c]));
      end
    end

    // Initialization in mid traffic
    phase = 5;
    stage_on = 1'b1;
    credit_on = 1'b1;
    stale_on = 1'b1;
    active_set = '{0, 1, 2, 3, 127, 200, 254, 255};
    run_cycles(2000);
    link_init();
    run_cycles(4000);

    // Directed limits: half-range step, same-channel pairs, window edge
    phase = 6;
    stage_on = 1'b0;
    credit_on = 1'b0;
    stale_on = 1'b0;
    allow_bypass = 1'b0;
    allow_lat = 1'b0;
    run_cycles(300);
    ret_manual = 1'b1;
    active_set = '{50};
    send_pair(50, 2048, -1, 0);
    send_pair(50, 5, 50, 9);
    send_pair(50, 14, 50, 12);
    peer_limit[50] = 14;
    stage_on = 1'b1;
    run_cycles(200);
    if (consumed[50] != 14)
      fail($sformatf("paired updates gave %0d credits, expected 14", consumed[50]));
    send_pair(50, 14 + StepMax, -1, 0);
    peer_limit[50] = 14 + StepMax;
    run_cycles(5);
    send_pair(50, 14 + StepMax + StepMax + 1, 50, 14);
    run_cycles(3500);
    if (consumed[50] != 14 + StepMax)
      fail($sformatf("window edge gave %0d credits, expected %0d", consumed[50], 14 + StepMax));
    $display("phase 6: channel 50 consumed %0d", consumed[50]);

    stage_on = 1'b0;
    run_cycles(300);

    // Latency bypass probes behind saturating bulk grants
    phase = 7;
    ret_manual = 1'b0;
    stage_on = 1'b1;
    credit_on = 1'b1;
    active_set = '{ProbeChan, 30, 31, 32, 33};
    probes_sent = 0;
    probes_granted = 0;
    for (int i = 0; i <= LatWaitMax; i++) lat_wait_hist[i] = 0;

    // First probe once the probe channel holds credit
    probe_timer = 200;
    run_cycles(6500);
    stage_on = 1'b0;
    run_cycles(300);
    $display("phase 7: probes %0d granted %0d, granted after 0/1/2 refusals %0d/%0d/%0d",
             probes_sent, probes_granted, lat_wait_hist[0], lat_wait_hist[1], lat_wait_hist[2]);
    if (probes_granted != probes_sent) fail("a latency probe was never bypassed");
    if (lat_wait_hist[LatWaitMax] == 0) fail("no probe waited for the rec_out slot");

    // One channel alone: back-to-back grants, limit updates meeting its
    // grants, and its counters past 4,096
    phase = 8;
    stage_on = 1'b1;
    credit_on = 1'b1;
    stale_on = 1'b1;
    active_set = '{SoloChan};
    cov_accept_grant = 0;
    cov_pending_grant = 0;
    cov_back_to_back = 0;
    cov_limit_wrap = 0;
    begin
      int consumed_before;
      consumed_before = consumed[SoloChan];
      run_cycles(6000);
      stage_on = 1'b0;
      run_cycles(300);
      $display("phase 8: channel %0d consumed %0d, back to back %0d", SoloChan,
               consumed[SoloChan] - consumed_before, cov_back_to_back);
      $display("phase 8: update with grant %0d, pending with grant %0d, limit wraps %0d",
               cov_accept_grant, cov_pending_grant, cov_limit_wrap);
      if (consumed[SoloChan] - consumed_before < Modulus)
        fail("single channel did not pass 4,096 credits");
      if (cov_back_to_back < 1000) fail("too few back-to-back grants of one channel");
      if (cov_accept_grant < 100) fail("too few accepted updates in the cycle of a grant");
      if (cov_pending_grant < 100) fail("too few pending increases in the cycle of a grant");
      if (cov_limit_wrap == 0) fail("no accepted limit wrapped past 4,095");
    end

    // Quanta below the minimum act as the minimum, so four backlogged
    // channels with quanta 0, 10, 67 and 68 bytes share equally
    phase = 9;
    allow_lat = 1'b0;
    allow_bypass = 1'b0;
    stage_on = 1'b1;
    credit_on = 1'b1;
    stale_on = 1'b1;
    active_set = '{70, 71, 72, 73};
    set_quantum(70, 0);
    set_quantum(71, 10);
    set_quantum(72, 67);
    set_quantum(73, 68);
    run_cycles(1000);
    for (int c = 0; c < N; c++) start_recs[c] = granted_recs[c];
    run_cycles(8000);
    begin
      real total;
      real share;
      total = 0;
      for (int c = 70; c <= 73; c++) total += granted_recs[c] - start_recs[c];
      for (int c = 70; c <= 73; c++) begin
        share = (granted_recs[c] - start_recs[c]) / total;
        $display("phase 9: channel %0d quantum %0d share %0.4f expected 0.2500", c, m_quantum[c],
                 share);
        if (share < 0.23 || share > 0.27) fail("share of a minimum quantum outside 0.02 of 0.25");
      end
    end
    stage_on = 1'b0;
    run_cycles(300);

    // Initialization with the link active, at every offset from the grants
    // and bypasses of mixed traffic on the phase 1 channels
    phase = 10;
    allow_lat = 1'b1;
    allow_bypass = 1'b1;
    stage_on = 1'b1;
    credit_on = 1'b1;
    stale_on = 1'b1;
    active_set = '{0, 1, 2, 3, 127, 200, 254, 255};
    begin
      int grants_before;
      int byp_before;
      int init_with_grant;
      grants_before = lat_grants + bulk_grants;
      byp_before = byp_grants;
      init_with_grant = 0;
      for (int k = 0; k < 48; k++) begin
        run_cycles(200 + k);
        if (grant_valid || byp_gnt) init_with_grant++;
        link_init_live();
      end
      run_cycles(2000);
      stage_on = 1'b0;
      run_cycles(500);
      $display("phase 10: 48 live initializations, %0d met a grant, grants %0d, bypasses %0d",
               init_with_grant, lat_grants + bulk_grants - grants_before, byp_grants - byp_before);
      if (init_with_grant == 0) fail("no live initialization met a grant");
      foreach (active_set[i])
      if (staged_q[active_set[i]].size() != 0)
        fail($sformatf(
             "channel %0d left %0d records staged", active_set[i], staged_q[active_set[i]].size()));
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("lat %0d bulk %0d bypass %0d release %0d stale %0d", lat_grants, bulk_grants,
             byp_grants, rel_grants, stale_sent);
    $display("TEST PASSED seed %0d", seed);
    $finish;
  end

endmodule
