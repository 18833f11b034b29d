// =============================================================================
// tb_rxchk.sv : unit testbench of the receive check
// =============================================================================

module tb_rxchk;
  import mc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam mc_cfg_t CFG = CFG_A;
  localparam int Flits = 20000;
  localparam int NakTimer = 24;
  localparam int Stages = 3;
  localparam int Watchdog = 100000;
  localparam int unsigned SeqMod = 1 << SeqW;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  mc_link_ctl_t link;
  mc_ctrl_t     ctrl;
  logic         flit_valid;
  mc_flit_t     flit;
  logic         room;
  logic         acc_valid;
  mc_payload_t  acc_payload;
  mc_ret_t      ret;
  mc_seq_t      exp_seq;
  logic         nak_req;
  logic         nak_sent;
  logic         flit_evt;
  logic         crc_evt;
  logic         seq_evt;
  logic         nak_evt;

  always #1 clk = ~clk;

  mc_rxchk #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .flit_valid (flit_valid),
      .flit       (flit),
      .room       (room),
      .acc_valid  (acc_valid),
      .acc_payload(acc_payload),
      .ret        (ret),
      .exp_seq    (exp_seq),
      .nak_req    (nak_req),
      .nak_sent   (nak_sent),
      .flit_evt   (flit_evt),
      .crc_evt    (crc_evt),
      .seq_evt    (seq_evt),
      .nak_evt    (nak_evt)
  );

  // ===========================================================================
  // Reference CRC, bit serial
  // ===========================================================================

  function automatic logic [31:0] crc32_ref(mc_flit_t f);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int k = 0; k < 60; k++) begin
      crc = crc ^ {24'h0, f[8*k+:8]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // ===========================================================================
  // Reference model of the check decision
  // ===========================================================================

  typedef struct {
    logic        acc;
    mc_payload_t payload;
    mc_ret_t     ret;
    logic        crc_bad;
    logic        seq_bad;
  } expect_t;

  typedef enum {
    M_NONE,
    M_PEND,
    M_SENT
  } nak_state_e;

  mc_seq_t    m_exp;
  mc_seq_t    m_late;
  nak_state_e m_nak;
  int         m_timer;
  int         errors;
  int         n_acc;
  int         n_nak;
  int         n_dup;
  int         n_bad;
  int         n_refused;
  int         n_expired;
  int         n_dropped;
  int         n_gap;
  int         n_gap_late;
  int         n_edge     [2][2];  // flits 511 and 512 ahead, by type and distance
  int         nak_timer;

  function automatic void fail(string msg);
    $display("ERROR t=%0t %s", $time, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // The NAK state stays at NONE while the link is down
  function automatic void raise_nak(logic live);
    if (live && m_nak == M_NONE) begin
      m_nak = M_PEND;
      n_nak++;
    end
  endfunction

  // One flit at its decision cycle. After active falls the distance is taken
  // from m_late, which counts on from E over the in-order flits dropped.
  function automatic expect_t decide(mc_flit_t f, logic room_now, logic live);
    expect_t      e;
    mc_link_hdr_t hdr;
    logic         good;
    logic         is_data;
    mc_seq_t      base;
    int unsigned  diff;
    hdr = f[63:0];
    e.acc = 1'b0;
    e.payload = f[CrcLo-1:64];
    e.ret = '0;
    e.crc_bad = 1'b0;
    e.seq_bad = 1'b0;
    good = (crc32_ref(f) == f[FlitW-1:CrcLo]) &&
        (hdr.ftype inside {FT_IDLE, FT_DATA, FT_IDLE_NAK, FT_DATA_NAK});
    if (!good) begin
      e.crc_bad = 1'b1;
      n_bad++;
      raise_nak(live);
      return e;
    end
    e.ret.valid      = 1'b1;
    e.ret.nak        = hdr.ftype[FtNakBit];
    e.ret.ack        = hdr.ack;
    e.ret.cred_valid = 2'b11;
    e.ret.cred       = {hdr.cred1, hdr.cred0};
    is_data          = hdr.ftype[FtDataBit];
    base             = live ? m_exp : m_late;
    diff             = (int'(hdr.seq) - int'(base) + SeqMod) % SeqMod;
    if (live && (diff == SeqMod / 2 - 1 || diff == SeqMod / 2)) n_edge[is_data][diff-SeqMod/2+1]++;

    // In order
    if (is_data && diff == 0) begin
      if (!live) begin
        m_late = m_late + 1'b1;
        n_dropped++;
      end else if (room_now) begin
        e.acc = 1'b1;
        m_exp = m_exp + 1'b1;
        if (m_nak == M_SENT) m_nak = M_NONE;
        n_acc++;
      end else begin
        n_refused++;
        raise_nak(live);
      end
      return e;
    end

    // Duplicate data, or an idle flit that names E or an older sequence
    if (diff == 0 || diff >= SeqMod / 2) begin
      if (is_data) n_dup++;
      return e;
    end

    // Gap or lost tail, a NAK only while the link is active
    e.seq_bad = 1'b1;
    if (live) begin
      n_gap++;
      raise_nak(live);
    end else begin
      n_gap_late++;
    end
    return e;
  endfunction

  // ===========================================================================
  // Transmitter model: sequence, replay and corruption
  // ===========================================================================

  mc_seq_t next_seq;
  logic    go_back;
  int      err_pct;
  int      idle_pct;
  int      dup_pct;
  int      room_pct;
  logic    clean_run;
  logic    skip_one;
  int      edge_pct;

  function automatic mc_flit_t make_flit(logic data, mc_seq_t seq, logic nak);
    mc_flit_t     f;
    mc_link_hdr_t hdr;
    for (int k = 0; k < 16; k++) f[32*k+:32] = $urandom;
    hdr.ftype = data ? (nak ? FT_DATA_NAK : FT_DATA) : (nak ? FT_IDLE_NAK : FT_IDLE);
    hdr.seq   = seq;
    hdr.ack   = mc_seq_t'($urandom);
    hdr.cred0 = mc_cred_upd_t'($urandom);
    hdr.cred1 = mc_cred_upd_t'($urandom);
    f[63:0]   = hdr;
    if (!data) f[CrcLo-1:64] = '0;
    f[FlitW-1:CrcLo] = crc32_ref(f);
    return f;
  endfunction

  function automatic mc_flit_t next_flit();
    mc_flit_t f;
    int       sel;
    logic     nak;
    // In-order data only, as the lanes deliver it between replays
    if (clean_run) begin
      if (go_back) begin
        go_back  = 1'b0;
        next_seq = m_exp;
      end
      if (skip_one) begin
        skip_one = 1'b0;
        next_seq = next_seq + 1'b1;
      end
      f = make_flit(1'b1, next_seq, 1'b0);
      next_seq = next_seq + 1'b1;
      return f;
    end

    nak = ($urandom_range(0, 9) == 0);
    sel = $urandom_range(0, 99);

    // Half the sequence space ahead and around it, where a gap turns into
    // a duplicate
    if ($urandom_range(0, 99) < edge_pct) begin
      int unsigned ahead;
      ahead = SeqMod / 2 - 1 + $urandom_range(0, 2);
      if ($urandom_range(0, 3) == 0) ahead = SeqMod - 1;
      return make_flit($urandom_range(0, 2) != 0, next_seq + mc_seq_t'(ahead), nak);
    end

    if (sel < idle_pct) begin
      f = make_flit(1'b0, next_seq, nak);
    end else if (sel < idle_pct + dup_pct) begin
      f = make_flit(1'b1, next_seq - mc_seq_t'($urandom_range(1, 300)), nak);
    end else if (sel < idle_pct + dup_pct + 2) begin
      // Skip ahead, as if flits were lost
      next_seq = next_seq + mc_seq_t'($urandom_range(1, 4));
      f = make_flit(1'b1, next_seq, nak);
      next_seq = next_seq + 1'b1;
    end else if (go_back || sel < idle_pct + dup_pct + 4) begin
      // Go back to the receiver's expected sequence, as a replay does
      go_back = 1'b0;
      next_seq = m_exp;
      f = make_flit(1'b1, next_seq, nak);
      next_seq = next_seq + 1'b1;
    end else begin
      f = make_flit(1'b1, next_seq, nak);
      next_seq = next_seq + 1'b1;
    end

    // Corruption: a flipped bit, or a good CRC over a bad type
    sel = $urandom_range(0, 99);
    if (sel < err_pct) begin
      int bit_pos;
      bit_pos = $urandom_range(0, FlitW - 1);
      f[bit_pos] = ~f[bit_pos];
    end else if (sel < err_pct + 1) begin
      f[3:0] = 4'($urandom_range(0, 1) ? FT_TRAIN : FT_RSVD);
      f[FlitW-1:CrcLo] = crc32_ref(f);
    end
    return f;
  endfunction

  // ===========================================================================
  // Stimulus, model timing and checks
  // ===========================================================================

  mc_flit_t              pipe_flit  [Stages];
  logic     [Stages-1:0] pipe_valid;
  expect_t               exp_q;
  logic                  exp_valid;
  logic                  send_en;
  int                    sent;
  int                    sent_delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      exp_valid  <= 1'b0;
    end else begin

      // Compare outputs decided in the previous cycle
      if (exp_valid) begin
        if (acc_valid != exp_q.acc)
          fail($sformatf("acc_valid %0d, expected %0d", acc_valid, exp_q.acc));
        if (exp_q.acc && acc_payload != exp_q.payload) fail("payload mismatch");
        if (ret.valid != exp_q.ret.valid) fail("ret.valid mismatch");
        if (exp_q.ret.valid && ret != exp_q.ret) fail("ret fields mismatch");
        if (!flit_evt) fail("flit_evt missing");
        if (crc_evt != exp_q.crc_bad) fail("crc_evt mismatch");
        if (seq_evt != exp_q.seq_bad)
          fail($sformatf("seq_evt %0d, expected %0d", seq_evt, exp_q.seq_bad));
        if (nak_evt != (exp_q.ret.valid && exp_q.ret.nak)) fail("nak_evt mismatch");
      end else begin
        if (acc_valid || ret.valid || flit_evt || crc_evt || seq_evt || nak_evt)
          fail("output without a flit");
      end
      if (nak_req != (m_nak == M_PEND))
        fail($sformatf("nak_req %0d, model state %s", nak_req, m_nak.name()));
      if (exp_seq != m_exp) fail($sformatf("exp_seq %0d, expected %0d", exp_seq, m_exp));

      // NAK bookkeeping of this cycle, then the decision of this cycle
      if (link.init) begin
        m_exp   = '0;
        m_nak   = M_NONE;
        m_timer = 0;
      end else if (!link.active) begin
        m_nak   = M_NONE;
        m_timer = 0;
      end else if (nak_sent && m_nak == M_PEND) begin
        m_nak   = M_SENT;
        m_timer = nak_timer;
      end else if (m_nak == M_SENT && m_timer > 0) begin
        m_timer--;
        if (m_timer == 0) begin
          m_nak = M_NONE;
          n_expired++;
        end
      end
      exp_valid <= pipe_valid[Stages-2];
      if (pipe_valid[Stages-2]) exp_q <= decide(pipe_flit[Stages-2], room, link.active);
      if (link.active || link.init) m_late = m_exp;

      for (int i = Stages - 1; i > 0; i--) begin
        pipe_flit[i]  <= pipe_flit[i-1];
        pipe_valid[i] <= pipe_valid[i-1];
      end
      pipe_flit[0]  <= flit;
      pipe_valid[0] <= flit_valid;
    end

    // Drivers
    flit_valid <= 1'b0;
    if (send_en && rst_n && (clean_run || $urandom_range(0, 9) != 0)) begin
      flit_valid <= 1'b1;
      flit       <= next_flit();
      sent++;
    end
    room <= ($urandom_range(0, 99) < room_pct);

    // Framer: commits the NAK some cycles after the request, only while sending
    nak_sent <= 1'b0;
    if (nak_req && !nak_sent && send_en && link.active) begin
      if (sent_delay == 0) begin
        nak_sent <= 1'b1;
        go_back = 1'b1;
        sent_delay <= $urandom_range(0, 6);
      end else begin
        sent_delay <= sent_delay - 1;
      end
    end
  end

  // Cycle watchdog
  int cycle;
  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles, %0d flits sent", cycle, sent);
  end

  // The request is a level held until the framer commits it or the link stops
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) nak_req && !nak_sent && link.active && !link.init |=> nak_req);

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int seed;

  typedef enum {
    RETRAIN_CLEAN,
    RETRAIN_LOST_ACTIVE,
    RETRAIN_LOST_LATE
  } retrain_e;

  // In-order data flits, one per cycle, with active falling while the
  // pipeline is full
  task automatic clean_retrain(retrain_e kind);
    int gap_start;
    int late_start;
    int dropped_start;
    int delay;
    send_en = 1'b0;
    repeat (Stages + 2) @(posedge clk);
    clean_run = 1'b1;
    room_pct  = 100;
    go_back   = 1'b1;
    send_en   = 1'b1;
    repeat (40) @(posedge clk);
    gap_start     = n_gap;
    late_start    = n_gap_late;
    dropped_start = n_dropped;

    // Lost flit, revealed while active or only after active falls
    if (kind == RETRAIN_LOST_ACTIVE) begin
      @(negedge clk);
      skip_one = 1'b1;
      while (n_gap == gap_start) @(posedge clk);
    end else if (kind == RETRAIN_LOST_LATE) begin
      @(negedge clk);
      skip_one = 1'b1;
      delay    = $urandom_range(0, 2);
      repeat (delay) @(negedge clk);
    end
    @(negedge clk);
    send_en     = 1'b0;
    link.active = 1'b0;
    repeat (5) @(posedge clk);

    $display(
        "retrain %s: %0d gaps logged while active, %0d after active fell, %0d in-order flits dropped",
        kind.name(), n_gap - gap_start, n_gap_late - late_start, n_dropped - dropped_start);
    unique case (kind)
      RETRAIN_CLEAN:
      if (n_gap != gap_start || n_gap_late != late_start || n_dropped - dropped_start < 2)
        fail("in-order run with a gap, or with fewer than two flits dropped after active fell");
      RETRAIN_LOST_ACTIVE:
      if (n_gap == gap_start || n_gap_late == late_start)
        fail("lost flit without a gap both before and after active fell");
      default:
      if (n_gap != gap_start || n_gap_late == late_start)
        fail("lost flit not revealed only after active fell");
    endcase

    @(negedge clk);
    link.active = 1'b1;
    clean_run   = 1'b0;
    room_pct    = 90;
    go_back     = 1'b1;
    send_en     = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    link           = '0;
    ctrl           = '0;
    ctrl.nak_timer = 16'(NakTimer);
    nak_timer      = NakTimer;
    edge_pct       = 0;
    flit_valid     = 1'b0;
    flit           = '0;
    room           = 1'b1;
    nak_sent       = 1'b0;
    send_en        = 1'b0;
    next_seq       = '0;
    go_back        = 1'b0;
    m_exp          = '0;
    m_late         = '0;
    m_nak          = M_NONE;
    m_timer        = 0;
    sent_delay     = 0;
    errors         = 0;
    err_pct        = 3;
    idle_pct       = 15;
    dup_pct        = 5;
    room_pct       = 97;
    clean_run      = 1'b0;
    skip_one       = 1'b0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    link.active = 1'b1;
    repeat (5) @(posedge clk);

    send_en = 1'b1;
    while (sent < Flits / 2) @(posedge clk);

    // Initialization: quiet pipeline, then sequence and NAK state to zero
    send_en = 1'b0;
    repeat (Stages + 10) @(posedge clk);
    link.init <= 1'b1;
    @(posedge clk);
    link.init <= 1'b0;
    next_seq = '0;
    repeat (2) @(posedge clk);

    err_pct  = 1;
    room_pct = 90;
    send_en  = 1'b1;
    while (sent < Flits * 5 / 8) @(posedge clk);

    // Retrain: E is kept and a held NAK is dropped
    while (nak_req == 1'b0) @(posedge clk);
    send_en = 1'b0;
    repeat (Stages + 2) @(posedge clk);
    link.active <= 1'b0;
    repeat (5) @(posedge clk);
    link.active <= 1'b1;
    go_back = 1'b1;
    send_en = 1'b1;
    while (sent < Flits * 11 / 16) @(posedge clk);

    // Retrains with in-order flits in the pipeline: none lost, one lost and
    // seen while active, and one lost and seen only after active fell
    clean_retrain(RETRAIN_CLEAN);
    while (sent < Flits * 45 / 64) @(posedge clk);
    clean_retrain(RETRAIN_LOST_ACTIVE);
    while (sent < Flits * 23 / 32) @(posedge clk);
    clean_retrain(RETRAIN_LOST_LATE);
    while (sent < Flits * 3 / 4) @(posedge clk);

    // Reset in mid-traffic; the next flit arrives in the first cycle after it
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    m_exp    = '0;
    m_late   = '0;
    m_nak    = M_NONE;
    m_timer  = 0;
    next_seq = '0;
    go_back  = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    while (sent < Flits * 25 / 32) @(posedge clk);

    // NAK timers of one cycle and of zero, which never expires, then flits
    // at 511 and 512 ahead of E
    begin
      int expired_start;
      int timers[2];
      timers = '{1, 0};
      foreach (timers[k]) begin
        send_en = 1'b0;
        repeat (Stages + 2) @(posedge clk);
        @(negedge clk);
        nak_timer      = timers[k];
        ctrl.nak_timer = 16'(timers[k]);
        expired_start  = n_expired;
        go_back        = 1'b1;
        send_en        = 1'b1;
        while (sent < Flits * (26 + k) / 32) @(posedge clk);
        $display("NAK timer %0d: %0d expiries", timers[k], n_expired - expired_start);
        if ((timers[k] == 0) != (n_expired == expired_start))
          fail($sformatf("NAK timer %0d: %0d expiries", timers[k], n_expired - expired_start));
      end
      send_en = 1'b0;
      repeat (Stages + 2) @(posedge clk);
      @(negedge clk);
      nak_timer      = NakTimer;
      ctrl.nak_timer = 16'(NakTimer);
      edge_pct       = 20;
      go_back        = 1'b1;
      send_en        = 1'b1;
      while (sent < Flits) @(posedge clk);
      send_en  = 1'b0;
      edge_pct = 0;
      repeat (Stages + 2) @(posedge clk);
      $display("edge: data at 511 %0d, at 512 %0d, idle at 511 %0d, at 512 %0d", n_edge[1][0],
               n_edge[1][1], n_edge[0][0], n_edge[0][1]);
      if (n_edge[1][0] == 0 || n_edge[1][1] == 0 || n_edge[0][0] == 0 || n_edge[0][1] == 0)
        fail("edge: a flit at 511 or 512 ahead of E was not checked");
    end

    send_en = 1'b0;
    repeat (20) @(posedge clk);

    $display(
        "flits %0d: accepted %0d, bad %0d, duplicates %0d, refused %0d, NAKs %0d, expiries %0d",
        sent, n_acc, n_bad, n_dup, n_refused, n_nak, n_expired);
    $display(
        "gaps %0d logged while active, after active fell %0d dropped in order and %0d gaps logged",
        n_gap, n_dropped, n_gap_late);
    if (n_acc < Flits / 4 || n_nak == 0 || n_dup == 0 || n_bad == 0 || n_refused == 0 ||
        n_expired == 0 || n_gap == 0 || n_dropped == 0 || n_gap_late == 0)
      fail("a required case was not reached");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED seed %0d", seed);
    $finish;
  end

endmodule
