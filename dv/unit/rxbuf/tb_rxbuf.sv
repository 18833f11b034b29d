// =============================================================================
// tb_rxbuf.sv : unit testbench of the receive buffer
// =============================================================================

module tb_rxbuf;
  import mc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam mc_cfg_t CFG = CFG_A;
  localparam int unsigned N = CFG.channels;
  localparam int Window = 8;
  localparam int StallWindow = 8;
  localparam int ReadyBound = 3;
  localparam int LatencyMax = 5;
  localparam int DrainLimit = 40000;
  localparam int BurstLengths[2] = '{40, 200};
  localparam int SweepChans = 200;
  localparam int ShapeBase = 224;
  localparam mc_chan_t WaitChan = 8'd240;
  localparam mc_chan_t StaleChan = 8'd241;
  localparam int StaleAhead = 4;
  localparam int unsigned Shapes = 11;
  localparam int InitOffsets = 16;
  localparam int SweepOffsets = 8;
  localparam int OffsetSweepBase = 192;
  localparam int OffsetSweepChans = 32;
  localparam int LostBase = 242;
  localparam int LostChans = 3;
  localparam int LostWindow[LostChans] = '{3, 2, 2};
  localparam mc_chan_t HoleChan = 8'd245;
  localparam mc_chan_t HoleLead = 8'd246;
  localparam int HoleCases = 16;
  localparam int HoleLoad = 40;
  localparam int HoleHeld = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  mc_link_ctl_t                 link;
  logic                         acc_valid;
  mc_payload_t                  acc_payload;
  logic                         room;
  logic         [N-1:0][10:0] unused;
  mc_rx_evt_t                   evt;
  logic                         m_tvalid;
  logic                         m_tready;
  logic         [    BeatW-1:0] m_tdata;
  logic         [BeatBytes-1:0] m_tkeep;
  logic                         m_tlast;
  logic         [    ChanW-1:0] m_tdest;
  logic         [          1:0] m_tuser;
  logic         [        N-1:0] rx_chan_ready;
  logic                         drop_evt;
  logic                         drop_second;
  mc_chan_t                     drop_chan;
  logic                         sweep_busy;

  always #1 clk = ~clk;

  // Cycle watchdog, far above the length of a passing run
  localparam int WatchdogCycles = 500_000;
  int watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_count > WatchdogCycles)
      $fatal(1, "watchdog: no finish in %0d cycles", WatchdogCycles);
  end

  mc_rxbuf #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .acc_valid    (acc_valid),
      .acc_payload  (acc_payload),
      .room         (room),
      .unused       (unused),
      .evt          (evt),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tdest      (m_tdest),
      .m_tuser      (m_tuser),
      .rx_chan_ready(rx_chan_ready),
      .drop_evt     (drop_evt),
      .drop_second  (drop_second),
      .drop_chan    (drop_chan),
      .sweep_busy   (sweep_busy)
  );

  // ===========================================================================
  // Records and expected beats
  // ===========================================================================

  typedef struct {
    mc_rec_hdr_t hdr;
    mc_cell_t    data;
    bit          extra_release;  // second release of its payload
  } rec_t;

  typedef struct {
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    logic [1:0]           user;
    bit                   alt;      // may close an aborted packet, see model_abort
    logic                 alt_cls;
  } beat_t;

  typedef struct {
    mc_chan_t   chan;
    logic [5:0] count;
  } rel_t;

  bit overdraw[N];  // sender ignores credit, model counts it
  int od_left[N];  // credit left by the check rule on overdraw channels
  rec_t txq[N][$];  // records not yet placed in a flit, per channel
  beat_t expq[N][$];  // beats still expected at the output
  rel_t relq[$];
  int window[N];
  int credit[N];  // sender view: window less unfreed records sent
  int held[N];  // credit model: received less freed
  bit open_m[N];  // model: packet open at the check
  bit half_m[N];  // model: first cell of a beat waiting
  rec_t half_rec[N];
  int drops_expected;
  int drops_seen;
  int lost_closes;
  mc_chan_t dropq[$];  // channels of dropped records, in arrival order
  bit burst_armed;
  int burst_first_expected;
  int burst_first_seen;
  int beats_seen;
  int errors;

  function automatic void fail(string msg);
    $display("ERROR t=%0t %s", $time, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic logic [BeatW-1:0] byte_mask(logic [BeatBytes-1:0] keep);
    logic [BeatW-1:0] mask;
    for (int k = 0; k < int'(BeatBytes); k++) mask[8*k+:8] = {8{keep[k]}};
    return mask;
  endfunction

  function automatic beat_t make_beat(rec_t a, rec_t b, bit two, bit aborted);
    beat_t bt;
    int    len_b;
    bt.data = '0;
    bt.keep = '0;
    for (int k = 0; k <= int'(a.hdr.len_m1); k++) begin
      bt.data[8*k+:8] = a.data[8*k+:8];
      bt.keep[k]      = 1'b1;
    end
    if (two) begin
      len_b = int'(b.hdr.len_m1) + 1;
      for (int k = 0; k < len_b; k++) begin
        bt.data[256+8*k+:8] = b.data[8*k+:8];
        bt.keep[32+k]       = 1'b1;
      end
    end
    bt.last = two ? b.hdr.eop : a.hdr.eop;
    bt.last = bt.last | aborted;
    bt.user = {aborted, a.hdr.cls};
    bt.alt = 1'b0;
    bt.alt_cls = 1'b0;
    return bt;
  endfunction

  function automatic beat_t flag_beat(logic cls);
    return '{data: '0, keep: '0, last: 1'b1, user: {1'b1, cls}, alt: 1'b0, alt_cls: 1'b0};
  endfunction

  // Credits a record takes at the check
  function automatic int record_need(rec_t r);
    return rec_is_release(r.hdr) ? int'(r.hdr.len_m1) + 1 : 1;
  endfunction

  // Reference rules for one complete record reaching the check, in arrival
  // order. A release takes its count, any other record one credit, and a
  // record that finds less credit left is dropped, as is the second release
  // of a payload.
  // Close of an aborted packet. A waiting first cell becomes an aborted
  // one-cell beat. Otherwise the last beat still expected carries the abort,
  // or leaves unchanged and is followed by a flag beat when it was picked
  // before the close. With no beat left to deliver a flag beat follows.
  function automatic void model_abort(mc_chan_t c);
    if (half_m[c]) begin
      expq[c].push_back(make_beat(half_rec[c], half_rec[c], 1'b0, 1'b1));
    end else if (expq[c].size() != 0) begin
      expq[c][$].alt     = 1'b1;
      expq[c][$].alt_cls = half_rec[c].hdr.cls;
    end else begin
      expq[c].push_back(flag_beat(half_rec[c].hdr.cls));
    end
    open_m[c] = 1'b0;
    half_m[c] = 1'b0;
  endfunction

  function automatic void model_record(rec_t r);
    mc_chan_t c;
    c = r.hdr.chan;
    if (r.extra_release || window[c] == 0 || (overdraw[c] && od_left[c] < record_need(r))) begin
      drops_expected++;
      dropq.push_back(c);
      if (burst_armed && burst_first_expected < 0) burst_first_expected = int'(c);
      // A data record lost from an open packet closes it as aborted
      if (!rec_is_release(r.hdr) && open_m[c]) begin
        model_abort(c);
        lost_closes++;
      end
      return;
    end
    if (rec_is_release(r.hdr)) begin
      if (overdraw[c]) od_left[c] -= record_need(r);
      relq.push_back('{chan: c, count: 6'(r.hdr.len_m1) + 6'd1});
      return;
    end

    // An orphan record is received and freed at once and leaves the credit
    if (!r.hdr.sop && !open_m[c]) return;
    if (overdraw[c]) od_left[c]--;
    open_m[c] = !r.hdr.eop;
    if (half_m[c]) begin
      expq[c].push_back(make_beat(half_rec[c], r, 1'b1, 1'b0));
      half_m[c] = 1'b0;
    end else if (r.hdr.eop) begin
      expq[c].push_back(make_beat(r, r, 1'b0, 1'b0));
    end else begin
      half_m[c]   = 1'b1;
      half_rec[c] = r;
    end
  endfunction

  function automatic void model_init();
    for (int c = 0; c < int'(N); c++) begin
      if (open_m[c]) model_abort(c);
      open_m[c] = 1'b0;
      half_m[c] = 1'b0;
    end
  endfunction

  // Records of flits in flight, kept apart while the model is deferred
  bit   defer_model;
  rec_t staged     [$];

  function automatic void take_record(rec_t r);
    if (defer_model) staged.push_back(r);
    else model_record(r);
  endfunction

  // ===========================================================================
  // Packet source
  // ===========================================================================

  function automatic void queue_packet(mc_chan_t c, int bytes, bit cls);
    int left;
    int first;
    left  = bytes;
    first = 1;
    while (left > 0) begin
      rec_t r;
      int   n;
      n = (left > 32) ? 32 : left;
      r.hdr.chan   = c;
      r.hdr.len_m1 = 5'(n - 1);
      r.hdr.cls    = cls;
      r.hdr.sop    = first[0];
      r.hdr.eop    = (left == n);
      for (int k = 0; k < 32; k++) r.data[8*k+:8] = (k < n) ? 8'($urandom) : 8'h00;
      txq[c].push_back(r);
      left -= n;
      first = 0;
    end
  endfunction

  function automatic rec_t release_rec(mc_chan_t c, int count);
    rec_t r;
    r.hdr.chan   = c;
    r.hdr.len_m1 = 5'(count - 1);
    r.hdr.cls    = 1'b0;
    r.hdr.sop    = 1'b1;
    r.hdr.eop    = 1'b0;
    r.data       = '0;
    return r;
  endfunction

  function automatic void queue_release(mc_chan_t c, int count);
    txq[c].push_front(release_rec(c, count));
  endfunction

  function automatic int random_size();
    int sel;
    sel = $urandom_range(0, 9);
    if (sel < 3) return $urandom_range(1, 32);
    if (sel < 5) return 64;
    if (sel < 8) return 256;
    return $urandom_range(33, 600);
  endfunction

  // ===========================================================================
  // Flit packer, as the transmitter fills payloads
  // ===========================================================================

  rec_t carry;
  int   carry_sent;
  bit   carry_valid;
  int   pad_pct;
  bit   two_releases;  // lets a payload carry a second release record

  // Channels in the order their head records must be sent, when not empty
  mc_chan_t order_chan[$];

  // Picks a channel whose head record may go, respecting the sender credit
  function automatic int next_chan();
    int start;
    if (order_chan.size() != 0) begin
      int c;
      c = int'(order_chan[0]);
      return (credit[c] >= record_need(txq[c][0])) ? c : -1;
    end
    start = $urandom_range(0, N - 1);
    for (int i = 0; i < int'(N); i++) begin
      int c;
      c = (start + i) % N;
      if (txq[c].size() != 0) begin
        if (credit[c] >= record_need(txq[c][0]) || window[c] == 0 || overdraw[c]) return c;
      end
    end
    return -1;
  endfunction

  function automatic bit build_flit(output mc_payload_t pay);
    int pos;
    int ends;
    bit any;
    bit released;
    pay      = '0;
    pos      = 0;
    ends     = 0;
    any      = 1'b0;
    released = 1'b0;

    if (carry_valid) begin
      int len;
      len = int'(carry.hdr.len_m1) + 1;
      for (int k = carry_sent; k < len; k++) pay[8*(k-carry_sent)+:8] = carry.data[8*k+:8];
      pos         = len - carry_sent;
      ends        = 1;
      any         = 1'b1;
      carry_valid = 1'b0;
      take_record(carry);
    end

    forever begin
      int   c;
      int   len;
      rec_t r;
      if (pos > int'(PayBytes) - 2) break;
      if ($urandom_range(0, 99) < pad_pct) break;
      c = next_chan();
      if (c < 0) break;
      r   = txq[c][0];
      len = rec_is_release(r.hdr) ? 0 : int'(r.hdr.len_m1) + 1;
      if (pos + 2 + len <= int'(PayBytes) && ends == 2) break;
      if (rec_is_release(r.hdr) && released && !two_releases) break;
      void'(txq[c].pop_front());
      if (order_chan.size() != 0) void'(order_chan.pop_front());
      if (window[c] != 0) credit[c] -= record_need(r);
      if (rec_is_release(r.hdr)) begin
        r.extra_release = released;
        released        = 1'b1;
      end
      pay[8*pos+:16] = r.hdr;
      any = 1'b1;
      pos += 2;
      for (int k = 0; k < len; k++) begin
        if (pos + k < int'(PayBytes)) pay[8*(pos+k)+:8] = r.data[8*k+:8];
      end
      if (pos + len <= int'(PayBytes)) begin
        pos += len;
        ends++;
        take_record(r);
      end else begin
        carry       = r;
        carry_sent  = int'(PayBytes) - pos;
        carry_valid = 1'b1;
        break;
      end
    end
    return any;
  endfunction

  // ===========================================================================
  // Drivers and monitors
  // ===========================================================================

  mc_rx_evt_t       evt_seen;
  bit               send_en;
  int               flight_cycle     [$];
  int               flight_count     [$];
  rec_t             flight_recs      [$];
  bit               init_arm;
  int               init_delay;
  int               init_at = -10;
  bit               init_done;
  int               lost_records;
  int               init_fifo_busy;
  int               init_parse_busy;
  int               ready_pct;
  int               tready_pct;
  bit               ready_force;
  logic     [N-1:0] ready_mask;
  int               low_beats        [N];
  bit               was_low          [N];
  int               cycle;
  bit               rst_held_q;
  int               refused;
  int               sent_flits;
  int               last_acc_cycle;
  int               last_tlast_cycle;
  mc_chan_t         last_tlast_chan;

  always @(posedge clk) begin
    mc_payload_t pay;
    cycle <= cycle + 1;

    // Credit model. Events apply a cycle after evt and unused follows them at
    // the next edge, as in mc_credgen. The sender takes its returns at the
    // same time, which is the earliest the check can show them. A discard is
    // a receive and a free at once. A release gives its count back at once,
    // except on overdraw channels, where it returns borrowed cells and lowers
    // the window instead.
    for (int i = 0; i < 2; i++) begin
      if (evt_seen.recv_valid[i]) begin
        mc_chan_t c;
        c = evt_seen.recv_chan[i];
        if (held[c] + 1 > window[c]) fail($sformatf("channel %0d received beyond its window", c));
        if (evt_seen.recv_disc[i]) credit[c]++;
        else held[c]++;
      end
      if (evt_seen.recv_disc[i] && !evt_seen.recv_valid[i]) fail("discard without a receive");
    end
    for (int i = 0; i < 2; i++) begin
      if (evt_seen.free_valid[i]) begin
        held[evt_seen.free_chan[i]]--;
        credit[evt_seen.free_chan[i]]++;
        if (held[evt_seen.free_chan[i]] < 0)
          fail($sformatf("channel %0d freed below zero", evt_seen.free_chan[i]));
      end
    end
    if (evt_seen.rel_valid) begin
      if (overdraw[evt_seen.rel_chan]) window[evt_seen.rel_chan] -= int'(evt_seen.rel_count);
      else credit[evt_seen.rel_chan] += int'(evt_seen.rel_count);
      if (window[evt_seen.rel_chan] < held[evt_seen.rel_chan])
        fail($sformatf("channel %0d released beyond its credit", evt_seen.rel_chan));
    end
    for (int c = 0; c < int'(N); c++) begin
      unused[c] <= (window[c] > held[c]) ? 11'(window[c] - held[c]) : '0;
    end
    evt_seen <= rst_n ? evt : '0;
    // The channel is that of the earlier record when two are dropped
    if (rst_n && drop_evt) begin
      drops_seen += drop_second ? 2 : 1;
      if (burst_armed && burst_first_seen < 0) burst_first_seen = int'(drop_chan);
      if (dropq.size() < (drop_second ? 2 : 1)) begin
        fail($sformatf("drop reported on channel %0d, none expected", drop_chan));
      end else begin
        if (dropq[0] != drop_chan)
          fail($sformatf("drop reported on channel %0d, expected %0d", drop_chan, dropq[0]));
        void'(dropq.pop_front());
        if (drop_second) void'(dropq.pop_front());
      end
    end
    if (rst_n && drop_second && !drop_evt) fail("drop_second without drop_evt");
    rst_held_q <= !rst_n;
    if (!rst_n && rst_held_q && (m_tvalid || evt.recv_valid != 0 || evt.recv_disc != 0 ||
                                 evt.free_valid != 0 || evt.rel_valid || drop_evt || sweep_busy))
      fail("output active in reset");

    // Deferred model. The records of a flit sent at one edge are checked in
    // the cycle that ends two edges later, and an initialization over either
    // of its two cycles discards them with the partial record.
    if (defer_model) begin
      if (init_arm) begin
        init_at   = cycle + init_delay;
        init_arm  = 1'b0;
        init_done = 1'b0;
      end
      while (flight_cycle.size() != 0 && flight_cycle[0] <= cycle - 2) begin
        bit lost;
        lost = flight_cycle[0] == init_at || flight_cycle[0] == init_at - 1;
        for (int k = 0; k < flight_count[0]; k++) begin
          rec_t r;
          r = flight_recs.pop_front();
          if (lost) lost_records++;
          else model_record(r);
        end
        void'(flight_cycle.pop_front());
        void'(flight_count.pop_front());
      end
      if (cycle == init_at) begin
        model_init();
        link.init <= 1'b1;
        init_fifo_busy += int'(dut.fifo_cnt_q != '0);
        init_parse_busy += int'(acc_valid || dut.prs_valid != '0);
      end
      if (cycle == init_at + 1) link.init <= 1'b0;
      if (cycle == init_at + 2) begin
        for (int c = 0; c < int'(N); c++) credit[c] = window[c] - held[c];
        init_done = 1'b1;
      end
    end

    // A release leaves in the cycle of its check, so the deferred model
    // above must have taken its record first
    if (rst_n && evt.rel_valid) begin
      if (relq.size() == 0) fail("unexpected release event");
      else begin
        rel_t e;
        e = relq.pop_front();
        if (e.chan != evt.rel_chan || e.count != evt.rel_count)
          fail($sformatf(
               "release %0d/%0d, expected %0d/%0d", evt.rel_chan, evt.rel_count, e.chan, e.count));
      end
    end

    // Every release checked before an initialization has left by the pulse
    if (rst_n && link.init && relq.size() != 0) begin
      fail($sformatf("%0d releases not raised before the initialization", relq.size()));
      relq.delete();
    end

    // Flit source; a flit follows a cycle in which room was high
    acc_valid <= 1'b0;
    if (send_en && rst_n && !link.init) begin
      if (!room) refused++;
      else if (build_flit(pay)) begin
        acc_valid   <= 1'b1;
        acc_payload <= pay;
        sent_flits++;
        last_acc_cycle <= cycle + 1;
        if (defer_model) begin
          flight_cycle.push_back(cycle);
          flight_count.push_back(staged.size());
          foreach (staged[k]) flight_recs.push_back(staged[k]);
          staged.delete();
        end
      end
    end

    // A flit of the pulse cycle still follows the partial record, and the
    // sender starts afresh after it
    if (defer_model && cycle == init_at) carry_valid = 1'b0;

    // Consumer readiness
    m_tready <= ($urandom_range(0, 99) < tready_pct);
    for (int c = 0; c < int'(N); c++) begin
      if (ready_force) rx_chan_ready[c] <= ready_mask[c];
      else if ($urandom_range(0, 99) >= ready_pct) rx_chan_ready[c] <= ~rx_chan_ready[c];
    end

    // Output monitor
    for (int c = 0; c < int'(N); c++) begin
      if (rx_chan_ready[c]) begin
        was_low[c]   = 1'b0;
        low_beats[c] = 0;
      end
    end
    if (rst_n && m_tvalid && m_tready) begin
      mc_chan_t c;
      c = m_tdest;
      beats_seen++;
      if (was_low[c]) begin
        low_beats[c]++;
        if (low_beats[c] > ReadyBound)
          fail($sformatf("channel %0d: %0d beats after its ready fell", c, low_beats[c]));
      end
      if (expq[c].size() == 0) begin
        fail($sformatf("unexpected beat on channel %0d", c));
      end else begin
        beat_t e;
        e = expq[c].pop_front();
        if (e.alt) begin
          if (m_tuser[1]) begin
            e.last    = 1'b1;
            e.user[1] = 1'b1;
          end else begin
            expq[c].push_front(flag_beat(e.alt_cls));
          end
        end
        if (m_tkeep != e.keep || m_tlast != e.last || m_tuser != e.user ||
            m_tdata != (e.data & byte_mask(
                e.keep
            )))
          fail($sformatf(
               "channel %0d beat mismatch keep %h/%h last %0d/%0d user %0d/%0d",
               c,
               m_tkeep,
               e.keep,
               m_tlast,
               e.last,
               m_tuser,
               e.user
               ));
      end
      if (m_tlast) begin
        last_tlast_cycle <= cycle;
        last_tlast_chan  <= c;
      end
    end
    for (int c = 0; c < int'(N); c++) begin
      if (!rx_chan_ready[c]) was_low[c] = 1'b1;
    end
  end

  // Cases reached inside the buffer, reported at the end
  int               cov_shared;
  int               cov_back_to_back;
  int               cov_forward;
  int               cov_flag;
  int               cov_tail_mark;
  int               cov_abort_half;
  int               cov_lost_close;
  int               cov_discard;
  int               cov_release;
  int               cov_full_cycles;
  int               cov_append_read;
  int               cov_link_follow;
  int               cov_drop_pair;
  int               cov_third_credit;
  int               cov_behind_release;
  logic [1:0]       rel_hist_valid;
  mc_chan_t [1:0]   rel_hist_chan;

  logic [1:0]       link_we_q;
  logic [1:0][10:0] link_waddr_q;

  int               bank_log         [N][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 2; i++) begin
        if (dut.wr_data[i])
          bank_log[dut.u_place.cand_hdr[i].chan].push_back(int'(dut.alloc_ptr[i]) / 256);
      end
      cov_shared += int'(dut.u_out.cur_shared);
      cov_back_to_back += int'(dut.u_out.back_to_back);
      cov_forward += int'(dut.u_out.fwd_hit_q);
      cov_flag += int'(dut.u_abort.set_flag);
      cov_tail_mark += int'(dut.u_abort.mark_tail);
      cov_abort_half += int'(dut.close_done && !dut.close_empty);
      cov_lost_close += int'(dut.head_abort);
      cov_discard += $countones(evt.recv_disc);
      cov_release += int'(evt.rel_valid);
      cov_drop_pair += int'(dut.drop[0] && dut.drop[1] &&
                            dut.prs_rec[0].hdr.chan != dut.prs_rec[1].hdr.chan);
      cov_full_cycles += int'(dut.u_place.bank_free == '0);
      // Records checked while credit their channel used is not yet in
      // unused: two takes, or a release on evt in this cycle or the two
      // before
      for (int i = 0; i < 2; i++) begin
        int       takes;
        bit       released;
        mc_chan_t c;
        c        = dut.prs_rec[i].hdr.chan;
        takes    = 0;
        released = i == 1 && evt.rel_valid && dut.rel_keep[0] && evt.rel_chan == c;
        for (int l = 0; l < 2; l++) begin
          for (int k = 0; k < 2; k++) takes += int'(dut.lag_q[l][k].valid && dut.lag_q[l][k].chan == c);
          released |= rel_hist_valid[l] && rel_hist_chan[l] == c;
        end
        if (dut.prs_valid[i]) begin
          cov_third_credit += int'(takes >= 2);
          cov_behind_release += int'(released);
        end
      end
      // A beat closes on the channel whose last beat is being read
      for (int i = 0; i < 2; i++) begin
        cov_append_read += int'(dut.beat_done[i] && dut.u_out.grant_valid &&
                                dut.u_out.grant_chan == dut.beat_chan[i]);
      end
      // A link read in the cycle after it was written
      for (int i = 0; i < 2; i++) begin
        cov_link_follow += int'(dut.link_re && link_we_q[i] && link_waddr_q[i] == dut.link_raddr);
      end
    end
    link_we_q      <= rst_n ? dut.u_link.link_we : 2'b00;
    link_waddr_q   <= dut.u_link.link_waddr;
    rel_hist_valid <= rst_n ? {rel_hist_valid[0], evt.rel_valid} : 2'b00;
    rel_hist_chan  <= {rel_hist_chan[0], evt.rel_chan};
  end

  // TKEEP is contiguous from byte 0
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid |-> ((m_tkeep & (m_tkeep + 1'b1)) == '0));

  // AXI4-Stream: held with stable data until accepted
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tdest
  ) && $stable(
      m_tuser
  ));

  // ===========================================================================
  // Helpers for the sequence
  // ===========================================================================

  function automatic int pending_beats();
    int total;
    total = 0;
    for (int c = 0; c < int'(N); c++) total += expq[c].size();
    return total;
  endfunction

  function automatic int pending_records();
    int total;
    total = carry_valid ? 1 : 0;
    for (int c = 0; c < int'(N); c++) total += txq[c].size();
    return total;
  endfunction

  task automatic drain(string phase);
    int waited;
    ready_force = 1'b1;
    ready_mask  = '1;
    tready_pct  = 100;
    waited      = 0;
    while ((pending_records() != 0 || pending_beats() != 0 || relq.size() != 0) &&
           waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (pending_beats() != 0 || relq.size() != 0 || pending_records() != 0)
      fail($sformatf(
           "%s: %0d beats, %0d releases, %0d records left",
           phase,
           pending_beats(),
           relq.size(),
           pending_records()
           ));
    for (int c = 0; c < int'(N); c++) begin
      if (held[c] != 0) fail($sformatf("%s: channel %0d still holds %0d cells", phase, c, held[c]));
    end
    if (dropq.size() != 0) fail($sformatf("%s: %0d drops never reported", phase, dropq.size()));
    if (sweep_busy) fail($sformatf("%s: sweep still busy", phase));
    $display("%s: done, %0d beats, %0d flits, %0d refused, drops %0d/%0d", phase, beats_seen,
             sent_flits, refused, drops_seen, drops_expected);
  endtask

  // Stop the flits, let the last one pass the check, then pulse link.init.
  // The model state is then the one the check holds at the pulse.
  task automatic pulse_init(int settle = 8);
    send_en = 1'b0;
    repeat (settle) @(posedge clk);
    carry_valid = 1'b0;
    model_init();
    link.init <= 1'b1;
    @(posedge clk);
    link.init <= 1'b0;
    for (int c = 0; c < int'(N); c++) credit[c] = window[c] - held[c];
  endtask

  // Open packets on the first channels with their last records held back,
  // then an initialization that leaves the packets to the sweep
  rec_t sweep_tails[N][$];

  task automatic start_sweep();
    for (int c = 0; c < SweepChans; c++) queue_packet(8'(c), 96 + 32 * $urandom_range(0, 4), 1'b0);
    for (int c = 0; c < SweepChans; c++) begin
      int keep_n;
      keep_n = txq[c].size() - $urandom_range(1, 2);
      while (txq[c].size() > keep_n) sweep_tails[c].push_front(txq[c].pop_back());
    end
    send_en = 1'b1;
    while (pending_records() > 1 || (pending_records() == 1 && !carry_valid)) @(posedge clk);
    pulse_init();
    repeat (2) @(posedge clk);
    if (!sweep_busy) fail("sweep_busy low after an initialization with open packets");
  endtask

  task automatic set_windows(int value);
    for (int c = 0; c < int'(N); c++) begin
      credit[c] = credit[c] + value - window[c];
      window[c] = value;
    end
  endtask

  // Aborts on a full buffer. Nine stalled channels hold open packets that
  // fill their windows, and the sweep closes them without taking a cell. A
  // stalled channel with credit then takes its whole window, and the records
  // of a ready channel must still find cells behind it.
  localparam int HoldOpen = 9;
  localparam mc_chan_t HoldStalled = 8'(HoldOpen);
  localparam mc_chan_t HoldReady = 8'(N - 1);
  localparam int HoldWait = 2000;

  task automatic marker_hold();
    int waited;
    int delivered;
    int free_before;
    int free_after;
    ready_force = 1'b1;
    ready_mask  = '0;
    tready_pct  = 100;
    pad_pct     = 0;
    set_windows(StallWindow);

    // Open packets of a whole window, their tails never sent
    for (int c = 0; c < HoldOpen; c++) begin
      queue_packet(8'(c), 32 * (StallWindow + 1), 1'b0);
      void'(txq[c].pop_back());
    end
    for (int c = HoldOpen + 1; c < int'(N) - 1; c++) queue_packet(8'(c), 32 * StallWindow, 1'b0);
    send_en = 1'b1;
    while (pending_records() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    free_before = $countones(dut.u_place.free_q);
    pulse_init();
    repeat (20) @(posedge clk);
    free_after = $countones(dut.u_place.free_q);
    $display("marker hold: %0d free cells before the sweep, %0d after it", free_before, free_after);
    if (sweep_busy) fail("marker hold: sweep not done");
    if (free_after != free_before) fail("marker hold: the sweep took cells");

    // The stalled channel uses its whole window, then the ready channel
    ready_mask[HoldReady] = 1'b1;
    for (int p = 0; p < StallWindow; p++) queue_packet(HoldStalled, 20, 1'b0);
    send_en = 1'b1;
    while (pending_records() != 0) @(posedge clk);
    for (int p = 0; p < StallWindow; p++) queue_packet(HoldReady, 20, 1'b0);
    waited = 0;
    while ((pending_records() != 0 || expq[HoldReady].size() != 0) && waited < HoldWait) begin
      @(posedge clk);
      waited++;
    end
    delivered = StallWindow - txq[HoldReady].size() - expq[HoldReady].size();
    $display("marker hold: %0d of %0d packets of the ready channel delivered in %0d cycles",
             delivered, StallWindow, waited);
    if (delivered != StallWindow)
      fail($sformatf("marker hold: ready channel %0d delivered %0d of %0d packets in %0d cycles",
                     HoldReady, delivered, StallWindow, HoldWait));
    drain("marker hold");
  endtask

  // Latency class first. Bulk beats of 32 channels and of channel LatChan,
  // whose next packet is of the latency class, wait behind low ready bits.
  // Once the bulk beat of LatChan is picked its head beat is of the latency
  // class, so the next beat on the port must be that one.
  localparam mc_chan_t LatChan = 8'd140;
  localparam int LatBulkBase = 100;

  mc_chan_t out_chan_log[$];
  logic     out_cls_log [$];

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      out_chan_log.push_back(m_tdest);
      out_cls_log.push_back(m_tuser[0]);
    end
  end

  task automatic latency_head();
    int at;
    ready_force = 1'b1;
    ready_mask  = '0;
    tready_pct  = 100;
    pad_pct     = 0;
    for (int c = LatBulkBase; c < LatBulkBase + 32; c++) begin
      for (int p = 0; p < 3; p++) queue_packet(8'(c), 64, 1'b0);
    end
    queue_packet(LatChan, 64, 1'b0);
    queue_packet(LatChan, 64, 1'b1);
    send_en = 1'b1;
    while (pending_records() != 0) @(posedge clk);
    repeat (30) @(posedge clk);
    out_chan_log.delete();
    out_cls_log.delete();
    ready_mask = '1;
    drain("latency head");

    at = -1;
    foreach (out_chan_log[k]) if (at < 0 && out_chan_log[k] == LatChan) at = k;
    if (at < 0 || at + 1 >= out_chan_log.size()) begin
      fail("latency head: bulk beat of the latency channel not seen");
    end else begin
      int behind;
      behind = 0;
      while (at + 1 + behind < out_chan_log.size() && out_chan_log[at+1+behind] != LatChan) behind++;
      $display("latency head: %0d bulk beats of other channels between the two beats of channel %0d",
               behind, LatChan);
      if (behind != 0)
        fail($sformatf("latency head: latency beat of channel %0d left %0d beats after its head",
                       LatChan, behind));
    end
  endtask

  // Latency class first for flag beats. Channel FlagBulk closes a bulk packet
  // and channel FlagLat a latency packet with a flag beat each, while 32
  // channels hold latency beats and 32 more hold bulk beats, all behind low
  // ready bits that are then raised together. The latency flag beat must
  // leave ahead of every bulk beat, and the bulk flag beat behind every
  // latency beat.
  localparam mc_chan_t FlagBulk = 8'd140;
  localparam mc_chan_t FlagLat = 8'd141;
  localparam int FlagLatBase = 100;
  localparam int FlagBulkBase = 150;

  task automatic latency_flag();
    int at_bulk_flag;
    int at_lat_flag;
    int last_lat;
    int first_bulk;
    ready_force          = 1'b1;
    ready_mask           = '0;
    tready_pct           = 100;
    pad_pct              = 0;

    // Open packets whose only beat is delivered, so the close needs a flag
    ready_mask[FlagBulk] = 1'b1;
    ready_mask[FlagLat]  = 1'b1;
    queue_packet(FlagBulk, 96, 1'b0);
    void'(txq[FlagBulk].pop_back());
    queue_packet(FlagLat, 96, 1'b1);
    void'(txq[FlagLat].pop_back());
    for (int c = 0; c < 32; c++) begin
      for (int p = 0; p < 2; p++) begin
        queue_packet(8'(FlagLatBase + c), 64, 1'b1);
        queue_packet(8'(FlagBulkBase + c), 64, 1'b0);
      end
    end
    send_en = 1'b1;
    while (pending_records() != 0 || expq[FlagBulk].size() != 0 || expq[FlagLat].size() != 0)
      @(posedge clk);
    ready_mask[FlagBulk] = 1'b0;
    ready_mask[FlagLat]  = 1'b0;
    repeat (30) @(posedge clk);
    pulse_init();
    repeat (30) @(posedge clk);
    if (sweep_busy) fail("latency flag: sweep not done");
    if (expq[FlagBulk].size() != 1 || expq[FlagLat].size() != 1)
      fail("latency flag: the closes do not wait as flag beats");
    out_chan_log.delete();
    out_cls_log.delete();
    ready_mask = '1;
    drain("latency flag");

    at_bulk_flag = -1;
    at_lat_flag  = -1;
    last_lat     = -1;
    first_bulk   = -1;
    foreach (out_chan_log[k]) begin
      if (out_chan_log[k] == FlagBulk) at_bulk_flag = k;
      else if (out_chan_log[k] == FlagLat) at_lat_flag = k;
      else if (out_cls_log[k]) last_lat = k;
      else if (first_bulk < 0) first_bulk = k;
    end
    $display("latency flag: latency flag beat at %0d, first bulk beat at %0d", at_lat_flag,
             first_bulk);
    $display("latency flag: bulk flag beat at %0d, last latency beat at %0d", at_bulk_flag,
             last_lat);
    if (at_lat_flag < 0 || at_bulk_flag < 0 || first_bulk < 0 || last_lat < 0)
      fail("latency flag: a flag beat or a class of beats not seen");
    else if (at_lat_flag > first_bulk)
      fail($sformatf("latency flag: latency flag beat of channel %0d behind a bulk beat", FlagLat));
    else if (at_bulk_flag < last_lat)
      fail($sformatf("latency flag: bulk flag of channel %0d before a latency beat", FlagBulk));
  endtask

  // Streams of records that take no cell, sent at the full flit rate while
  // the reader empties stalled channels at one beat per cycle. Channels
  // below ReadChans hold the beats, the orphan channels get tails of packets
  // that were never opened, and the release channels one-credit releases.
  // No flit may be refused.
  localparam int ReadChans = 128;
  localparam int OrphanBase = 128;
  localparam int OrphanChans = 64;
  localparam int ReleaseBase = 192;
  localparam int ReleaseChans = 64;
  localparam int StreamRecords = 1200;

  bit stream_on;
  int stream_read_both;
  int stream_disc_both;

  always @(posedge clk) begin
    if (rst_n && stream_on) begin
      stream_read_both += int'(dut.rd_credit == 2'b11);
      stream_disc_both += int'(dut.rd_credit == 2'b11 && evt.recv_disc != '0);
    end
  end

  function automatic rec_t orphan_rec(mc_chan_t c);
    rec_t r;
    r.hdr.chan   = c;
    r.hdr.len_m1 = 5'd19;
    r.hdr.cls    = 1'b0;
    r.hdr.sop    = 1'b0;
    r.hdr.eop    = 1'b1;
    for (int k = 0; k < 32; k++) r.data[8*k+:8] = (k < 20) ? 8'($urandom) : 8'h00;
    return r;
  endfunction

  // Two-cell beats on the read channels, held behind low ready bits
  task automatic fill_for_reads();
    ready_force = 1'b1;
    ready_mask  = '0;
    tready_pct  = 100;
    pad_pct     = 0;
    set_windows(StallWindow);
    for (int c = 0; c < ReadChans; c++) begin
      for (int p = 0; p < StallWindow / 2; p++) queue_packet(8'(c), 64, 1'b0);
    end
    send_en = 1'b1;
    while (pending_records() != 0) @(posedge clk);
    repeat (30) @(posedge clk);
  endtask

  // Sends the records queued in order_chan with every consumer ready
  task automatic run_stream(string phase);
    int start_cycle;
    int start_flits;
    int start_refused;
    int start_beats;
    stream_read_both = 0;
    stream_disc_both = 0;
    start_cycle      = cycle;
    start_flits      = sent_flits;
    start_refused    = refused;
    start_beats      = beats_seen;
    ready_mask       = '1;
    stream_on        = 1'b1;
    while (pending_records() != 0) @(posedge clk);
    stream_on = 1'b0;
    $display("%s: %0d flits in %0d cycles, %0d refused, %0d beats out, %0d cycles with two read frees, %0d of them with a discard checked",
             phase, sent_flits - start_flits, cycle - start_cycle, refused - start_refused,
             beats_seen - start_beats, stream_read_both, stream_disc_both);
    if (refused != start_refused)
      fail($sformatf("%s: %0d flits refused", phase, refused - start_refused));
    if (stream_read_both == 0) fail($sformatf("%s: the reader never took both free slots", phase));
    drain(phase);
  endtask

  task automatic orphan_stream();
    fill_for_reads();
    for (int k = 0; k < StreamRecords; k++) begin
      mc_chan_t c;
      c = mc_chan_t'(OrphanBase + k % OrphanChans);
      txq[c].push_back(orphan_rec(c));
      order_chan.push_back(c);
    end
    run_stream("orphan stream");
    if (stream_disc_both == 0) fail("orphan stream: no discard met two read frees");
  endtask

  // A one-credit release and an orphan tail end in every flit
  task automatic release_stream();
    fill_for_reads();
    for (int k = 0; k < StreamRecords / 2; k++) begin
      mc_chan_t c;
      c = mc_chan_t'(ReleaseBase + k % ReleaseChans);
      txq[c].push_back(release_rec(c, 1));
      order_chan.push_back(c);
      c = mc_chan_t'(OrphanBase + k % OrphanChans);
      txq[c].push_back(orphan_rec(c));
      order_chan.push_back(c);
    end
    run_stream("release stream");
  endtask

  // Payloads with two release records. The second one of each payload is
  // dropped and reported, and a packet sent behind it on each channel is
  // delivered whole.
  localparam int PairBase = 100;
  localparam int Pairs = 8;

  task automatic release_pair();
    int start_drops;
    int start_seen;
    ready_force  = 1'b1;
    ready_mask   = '1;
    tready_pct   = 100;
    pad_pct      = 0;
    two_releases = 1'b1;
    start_drops  = drops_expected;
    start_seen   = drops_seen;
    for (int p = 0; p < Pairs; p++) begin
      mc_chan_t first;
      mc_chan_t second;
      first  = mc_chan_t'(PairBase + 2 * p);
      second = mc_chan_t'(PairBase + 2 * p + 1);
      txq[first].push_back(release_rec(first, 2));
      txq[second].push_back(release_rec(second, 3));
      order_chan.push_back(first);
      order_chan.push_back(second);
    end
    send_en = 1'b1;
    while (order_chan.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    two_releases = 1'b0;
    for (int c = PairBase; c < PairBase + 2 * Pairs; c++) queue_packet(8'(c), 64, 1'b0);
    drain("release pair");
    $display("release pair: %0d drops expected, %0d reported", drops_expected - start_drops,
             drops_seen - start_seen);
    if (drops_expected - start_drops != Pairs || drops_seen - start_seen != Pairs)
      fail($sformatf("release pair: %0d drops reported, expected %0d", drops_seen - start_seen,
                     Pairs));

    // The sender cannot know that the dropped releases took their credit
    for (int c = PairBase; c < PairBase + 2 * Pairs; c++) credit[c] = window[c] - held[c];
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int    seed;
  string test_name;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    link           = '0;
    acc_valid      = 1'b0;
    acc_payload    = '0;
    unused         = '0;
    evt_seen       = '0;
    m_tready       = 1'b0;
    rx_chan_ready  = '1;
    send_en        = 1'b0;
    ready_pct      = 97;
    tready_pct     = 80;
    ready_force    = 1'b0;
    ready_mask     = '1;
    pad_pct        = 0;
    carry_valid    = 1'b0;
    two_releases   = 1'b0;
    cycle          = 0;
    drops_expected = 0;
    drops_seen     = 0;
    burst_armed    = 1'b0;
    errors         = 0;
    for (int c = 0; c < int'(N); c++) begin
      window[c] = Window;
      credit[c] = Window;
      held[c]   = 0;
      open_m[c] = 1'b0;
      half_m[c] = 1'b0;
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // A named test runs its own phase alone
    if ($value$plusargs("TEST=%s", test_name)) begin
      if (test_name == "marker_hold") marker_hold();
      else if (test_name == "latency_head") latency_head();
      else if (test_name == "latency_flag") latency_flag();
      else if (test_name == "orphan_stream") orphan_stream();
      else if (test_name == "release_stream") release_stream();
      else if (test_name == "release_pair") release_pair();
      else fail($sformatf("unknown test %s", test_name));
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED seed %0d test %s", seed, test_name);
      $finish;
    end

    // Latency of a 64-byte packet into an idle buffer
    ready_force = 1'b1;
    tready_pct  = 100;
    queue_packet(8'd17, 64, 1'b1);
    send_en = 1'b1;
    repeat (20) @(posedge clk);
    if (last_tlast_chan != 8'd17 || last_tlast_cycle - last_acc_cycle > LatencyMax)
      fail($sformatf("latency %0d cycles", last_tlast_cycle - last_acc_cycle));
    $display("latency: acc_valid of the last flit to TLAST, %0d cycles",
             last_tlast_cycle - last_acc_cycle);
    drain("latency");

    // Sustained rate: 256-byte packets over 32 channels, consumer always ready
    begin
      int start_cycle;
      int start_flits;
      int start_refused;
      int start_beats;
      for (int p = 0; p < 40; p++) begin
        for (int c = 0; c < 32; c++) queue_packet(8'(c * 8), 256, 1'b0);
      end
      start_cycle   = cycle;
      start_flits   = sent_flits;
      start_refused = refused;
      start_beats   = beats_seen;
      while (pending_records() != 0) @(posedge clk);
      $display("rate: %0d flits in %0d cycles, %0d refused, %0d beats out",
               sent_flits - start_flits, cycle - start_cycle, refused - start_refused,
               beats_seen - start_beats);
      if ((sent_flits - start_flits) * 100 < (cycle - start_cycle) * 99 ||
          (refused - start_refused) * 1000 > sent_flits - start_flits)
        fail("sustained input rate not reached");
    end
    drain("rate");

    // Random traffic over many channels with releases, padding and stalls
    ready_force = 1'b0;
    tready_pct  = 80;
    pad_pct     = 3;
    for (int c = 200; c < 204; c++) begin
      window[c] = 0;
      credit[c] = 0;
    end
    for (int p = 0; p < 2500; p++) begin
      mc_chan_t c;
      c = 8'($urandom_range(0, 255));
      if ($urandom_range(0, 3) == 0) c = 8'($urandom_range(0, 7));
      queue_packet(c, random_size(), $urandom_range(0, 4) == 0);
      // A release waits for its whole count, and the first cell of an open
      // beat may hold one credit of its channel meanwhile
      if ($urandom_range(0, 30) == 0)
        queue_release(8'($urandom_range(0, 255)), $urandom_range(1, Window - 1));
      if (p % 100 == 99) begin
        while (pending_records() > 200) @(posedge clk);
      end
    end
    drain("random");

    // Two records of one channel in a flit with one credit left
    ready_force = 1'b1;
    ready_mask  = '1;
    tready_pct  = 100;
    pad_pct     = 0;
    for (int c = 204; c < 208; c++) begin
      ready_mask[c] = 1'b0;
      window[c]     = 1;
      credit[c]     = 1;
      overdraw[c]   = 1'b1;
      od_left[c]    = 1;
      for (int p = 0; p < 4; p++) queue_packet(8'(c), 20, 1'b0);
      while (pending_records() != 0) @(posedge clk);
    end
    repeat (30) @(posedge clk);
    for (int c = 204; c < 208; c++) begin
      if (expq[c].size() != 1) fail($sformatf("channel %0d holds %0d beats", c, expq[c].size()));
    end
    drain("credit");
    for (int c = 204; c < 208; c++) begin
      overdraw[c] = 1'b0;
      window[c]   = Window;
      credit[c]   = Window;
    end

    // Records of one channel that need a third and fourth credit within two
    // cycles, and records right behind a release of their channel, each
    // shape once beyond and once within the channel's credit. Items are
    // 20-byte one-cell packets (0) or releases of the given count, so two
    // items end in every flit.
    begin
      int   shape_window[Shapes];
      int   shape_stored[Shapes];
      int   shape_items [Shapes][$];
      int   at;
      shape_window = '{2, 3, 4, 5, 7, 5, 6, 3, 33, 8, 9};
      shape_stored = '{2, 3, 4, 2, 4, 3, 4, 3, 2, 3, 4};
      shape_items[0] = '{0, 0, 0, 0};
      shape_items[1] = '{0, 0, 0, 0};
      shape_items[2] = '{0, 0, 0, 0};
      shape_items[3] = '{3, 0, 0, 0, 0};
      shape_items[4] = '{3, 0, 0, 0, 0};
      shape_items[5] = '{0, 0, 2, 0, 0};
      shape_items[6] = '{0, 0, 2, 0, 0};
      shape_items[7] = '{4, 0, 0, 0, 0};
      shape_items[8] = '{31, 0, 0, 0, 0};
      shape_items[9] = '{2, 0, 3, 0, 0, 0};
      shape_items[10] = '{2, 0, 3, 0, 0, 0};
      for (int sh = 0; sh < int'(Shapes); sh++) begin
        mc_chan_t c;
        c             = mc_chan_t'(ShapeBase + sh);
        ready_mask[c] = 1'b0;
        window[c]     = shape_window[sh];
        credit[c]     = shape_window[sh];
        overdraw[c]   = 1'b1;
        od_left[c]    = shape_window[sh];
        foreach (shape_items[sh][k]) begin
          if (shape_items[sh][k] == 0) queue_packet(c, 20, 1'b0);
          else txq[c].push_back(release_rec(c, shape_items[sh][k]));
        end
        at = cycle;
        while (pending_records() != 0) @(posedge clk);
        if (cycle - at > (shape_items[sh].size() + 1) / 2 + 2)
          fail($sformatf("shape %0d took %0d cycles to send", sh, cycle - at));
      end
      repeat (30) @(posedge clk);
      for (int sh = 0; sh < int'(Shapes); sh++) begin
        mc_chan_t c;
        c = mc_chan_t'(ShapeBase + sh);
        if (expq[c].size() != shape_stored[sh])
          fail($sformatf("shape %0d: %0d records stored, expected %0d", sh, expq[c].size(),
                         shape_stored[sh]));
      end
    end
    drain("overrun");
    for (int c = ShapeBase; c < ShapeBase + int'(Shapes); c++) begin
      overdraw[c] = 1'b0;
      window[c]   = Window;
      credit[c]   = Window;
    end

    // Records of two channels without credit dropped in one flit
    for (int c = 208; c < 216; c++) begin
      window[c] = 0;
      credit[c] = 0;
    end
    for (int p = 0; p < 8; p++) begin
      queue_packet(8'(208 + $urandom_range(0, 3)), 20, 1'b0);
      queue_packet(8'(212 + $urandom_range(0, 3)), 20, 1'b0);
      while (pending_records() != 0) @(posedge clk);
    end
    drain("drop");
    for (int c = 208; c < 216; c++) begin
      window[c] = Window;
      credit[c] = Window;
    end

    // Two releases in one payload
    release_pair();

    // Bursts of drops, two per flit, each drop reported in order
    for (int c = 216; c < 224; c++) begin
      window[c] = 0;
      credit[c] = 0;
    end
    foreach (BurstLengths[b]) begin
      int start_seen;
      int start_expected;
      start_seen           = drops_seen;
      start_expected       = drops_expected;
      burst_first_expected = -1;
      burst_first_seen     = -1;
      burst_armed          = 1'b1;

      // The first record goes alone, so that its channel is a random one
      queue_packet(8'(216 + $urandom_range(0, 7)), 20, 1'b0);
      while (pending_records() != 0) @(posedge clk);
      for (int r = 1; r < BurstLengths[b]; r++) queue_packet(8'(216 + $urandom_range(0, 7)), 20, 1'b0);
      while (pending_records() != 0) @(posedge clk);
      repeat (10) @(posedge clk);
      burst_armed = 1'b0;
      $display("burst: %0d records dropped, %0d reported, first on channel %0d, reported %0d",
               drops_expected - start_expected, drops_seen - start_seen, burst_first_expected,
               burst_first_seen);
      if (drops_expected - start_expected != BurstLengths[b] ||
          drops_seen - start_seen != BurstLengths[b])
        fail($sformatf("burst of %0d drops: %0d expected, %0d reported", BurstLengths[b],
                       drops_expected - start_expected, drops_seen - start_seen));
      if (burst_first_seen != burst_first_expected)
        fail($sformatf("burst: first drop reported on channel %0d, expected %0d",
                       burst_first_seen, burst_first_expected));
    end
    drain("burst");
    for (int c = 216; c < 224; c++) begin
      window[c] = Window;
      credit[c] = Window;
    end

    // Records lost from open packets. Each channel loses the rest of a packet
    // for lack of credit, which closes the packet as aborted: with a waiting
    // first cell, with its last beat still held, and with every beat already
    // delivered. Orphaned records sent within credit afterwards are
    // discarded, and the next packet is delivered whole.
    begin
      rec_t     prefix       [$];
      int       start_closes;
      mc_chan_t c;
      start_closes = lost_closes;
      ready_force  = 1'b1;
      ready_mask   = '1;
      tready_pct   = 100;
      pad_pct      = 0;
      for (int k = 0; k < LostChans; k++) begin
        c             = mc_chan_t'(LostBase + k);
        ready_mask[c] = 1'b0;
        overdraw[c]   = 1'b1;
        window[c]     = LostWindow[k];
        credit[c]     = LostWindow[k];
        od_left[c]    = LostWindow[k];
      end

      // Waiting first cell and held last beat, the channels in one stream
      queue_packet(mc_chan_t'(LostBase), 160, 1'b0);
      queue_packet(mc_chan_t'(LostBase + 1), 128, 1'b1);
      while (pending_records() != 0) @(posedge clk);

      // Every beat delivered before the loss, the rest sent without credit
      c = mc_chan_t'(LostBase + 2);
      ready_mask[c] = 1'b1;
      queue_packet(c, 128, 1'b0);
      while (txq[c].size() > 2) prefix.push_front(txq[c].pop_back());
      while (pending_records() != 0 || expq[c].size() != 0) @(posedge clk);
      repeat (10) @(posedge clk);
      window[c] = 0;
      repeat (4) @(posedge clk);
      while (prefix.size() != 0) txq[c].push_back(prefix.pop_front());
      while (pending_records() != 0) @(posedge clk);
      repeat (30) @(posedge clk);
      if (lost_closes - start_closes != LostChans)
        fail($sformatf(
             "lost record: %0d packets closed, expected %0d", lost_closes - start_closes, LostChans
             ));

      // New credit, orphaned records, then a whole packet
      for (int k = 0; k < LostChans; k++) begin
        c = mc_chan_t'(LostBase + k);
        window[c] = held[c] + 4;
        credit[c] = 4;
        od_left[c] = 4;
      end
      repeat (6) @(posedge clk);
      for (int k = 0; k < LostChans; k++) begin
        c = mc_chan_t'(LostBase + k);
        queue_packet(c, 96, 1'b0);
        void'(txq[c].pop_front());
        queue_packet(c, 64, 1'b0);
      end
      while (pending_records() != 0) @(posedge clk);
      repeat (30) @(posedge clk);
      for (int k = 0; k < LostChans; k++) begin
        c = mc_chan_t'(LostBase + k);
        if (open_m[c]) fail($sformatf("lost record: channel %0d left open", c));
      end
    end
    drain("lost record");
    for (int k = 0; k < LostChans; k++) begin
      overdraw[LostBase+k] = 1'b0;
      window[LostBase+k]   = Window;
      credit[LostBase+k]   = Window;
    end

    // Lost second record of a two-record packet. The first cell waits as the
    // first half of a beat when the second record is dropped. The case bits
    // select a lead record that moves the second record into the next flit,
    // a stalled channel with earlier packets held, the class of the packet
    // and traffic on other channels.
    for (int k = 0; k < HoleCases; k++) begin
      int start_closes;
      int held_packets;
      held_packets         = k[1] ? HoleHeld : 0;
      start_closes         = lost_closes;
      ready_force          = 1'b1;
      ready_mask           = '1;
      ready_mask[HoleChan] = !k[1];
      tready_pct           = 100;
      pad_pct              = 0;
      overdraw[HoleChan]   = 1'b1;
      window[HoleChan]     = held_packets + 1;
      credit[HoleChan]     = held_packets + 1;
      od_left[HoleChan]    = held_packets + 1;
      repeat (6) @(posedge clk);
      for (int i = 0; i < held_packets; i++) queue_packet(HoleChan, 20, 1'b0);
      while (pending_records() != 0) @(posedge clk);
      repeat (10) @(posedge clk);
      if (k[3]) begin
        for (int i = 0; i < 64; i++) queue_packet(mc_chan_t'(HoleLoad + i % 8), random_size(), i[3]);
        repeat (40) @(posedge clk);
      end
      if (k[0]) queue_packet(HoleLead, 8, 1'b0);
      queue_packet(HoleChan, 42, k[2]);
      while (pending_records() != 0) @(posedge clk);
      repeat (30) @(posedge clk);
      if (lost_closes - start_closes != 1)
        fail($sformatf("hole %0d: %0d packets closed, expected 1", k, lost_closes - start_closes));
      drain($sformatf("hole %0d", k));
      overdraw[HoleChan] = 1'b0;
      window[HoleChan]   = Window;
      credit[HoleChan]   = Window;
    end

    // Full buffer: 255 stalled channels hold cells and one channel keeps flowing
    set_windows(StallWindow);
    pad_pct     = 0;
    ready_force = 1'b1;
    ready_mask  = '0;
    tready_pct  = 100;
    for (int c = 0; c < int'(N) - 1; c++) queue_packet(8'(c), 32 * StallWindow, 1'b0);
    while (pending_records() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    ready_mask[N-1] = 1'b1;
    begin
      int start_beats;
      int waited;
      start_beats = beats_seen;
      for (int p = 0; p < 60; p++) queue_packet(8'(N - 1), random_size(), 1'b0);
      waited = 0;
      while ((pending_records() != 0 || expq[N-1].size() != 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (expq[N-1].size() != 0) fail("ready channel blocked behind stalled channels");
      for (int c = 0; c < int'(N) - 1; c++) begin
        if (expq[c].size() != StallWindow / 2) fail($sformatf("stalled channel %0d moved", c));
      end
      $display("stall: %0d beats of the ready channel in %0d cycles", beats_seen - start_beats,
               waited);
    end
    // Read rate: every stalled channel released at once, consumer always ready
    begin
      int start_cycle;
      int start_beats;
      ready_mask  = '1;
      start_cycle = cycle;
      start_beats = beats_seen;
      while (beats_seen - start_beats < 1000) @(posedge clk);
      $display("read rate: 1000 beats in %0d cycles", cycle - start_cycle);
      if (cycle - start_cycle > 1010) fail("read rate below one beat per cycle");
    end
    drain("stall");
    set_windows(Window);

    // Full buffer of single-cell beats; two freed cells in one bank must take a pair
    ready_force = 1'b1;
    ready_mask  = '0;
    tready_pct  = 100;
    for (int c = 0; c < int'(N); c++) begin
      bank_log[c].delete();
      for (int p = 0; p < StallWindow; p++) queue_packet(8'(c), 32, 1'b0);
    end
    while (pending_records() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    begin
      int pair_chan;
      pair_chan = -1;
      for (int c = 0; c < int'(N); c++) begin
        if (pair_chan < 0 && bank_log[c].size() >= 2 && bank_log[c][0] == bank_log[c][1])
          pair_chan = c;
      end
      if (pair_chan < 0) begin
        fail("no channel with two head cells in one bank");
      end else begin
        for (int k = 0; k < 2; k++) begin
          ready_mask[pair_chan] = 1'b1;
          @(posedge clk);
          ready_mask[pair_chan] = 1'b0;
          repeat (10) @(posedge clk);
        end
        if (expq[pair_chan].size() != StallWindow - 2)
          fail("single ready pulses moved other beats");
        queue_packet(8'(pair_chan), 64, 1'b0);
        repeat (30) @(posedge clk);
        $display("pair: channel %0d, bank %0d", pair_chan, bank_log[pair_chan][0]);
      end
    end
    drain("pair");

    // Peer reset: open packets are aborted, complete ones delivered
    ready_force = 1'b0;
    tready_pct  = 70;
    for (int c = 0; c < 40; c++) begin
      queue_packet(8'(c), random_size(), 1'b0);
      queue_packet(8'(c), 96 + 32 * $urandom_range(0, 6), $urandom_range(0, 1));
    end
    // Hold back each second packet's tail so that it is open at the reset
    begin
      rec_t tails[N][$];
      for (int c = 0; c < 40; c++) begin
        int keep_n;
        keep_n = txq[c].size() - $urandom_range(1, 3);
        while (txq[c].size() > keep_n) tails[c].push_front(txq[c].pop_back());
      end
      while (pending_records() > 1 || (pending_records() == 1 && !carry_valid)) @(posedge clk);
      pulse_init();
      repeat (3) @(posedge clk);

      // Orphaned tails are discarded and their credit returned
      for (int c = 0; c < 40; c++) begin
        while (tails[c].size() != 0) txq[c].push_back(tails[c].pop_front());
        queue_packet(8'(c), random_size(), 1'b1);
      end
      send_en = 1'b1;
    end
    drain("init");

    // Second initialization requested during the sweep of the first. The
    // packets sent between the two use the channels swept last.
    ready_force = 1'b0;
    tready_pct  = 70;
    pad_pct     = 0;
    begin
      int held_cycles;
      start_sweep();

      // A release and four records behind it on a channel with credit for
      // the release and two records, all behind the sweep
      ready_mask[WaitChan] = 1'b0;
      overdraw[WaitChan]   = 1'b1;
      window[WaitChan]     = 5;
      credit[WaitChan]     = 5;
      od_left[WaitChan]    = 5;
      txq[WaitChan].push_back(release_rec(WaitChan, 3));
      for (int k = 0; k < 4; k++) queue_packet(WaitChan, 20, 1'b0);
      send_en = 1'b1;
      while (pending_records() > 0) @(posedge clk);
      if (expq[WaitChan].size() != 2)
        fail($sformatf("%0d records stored behind a release, expected 2",
                       expq[WaitChan].size()));

      // A complete packet of two cells, one of one cell, and an open packet
      queue_packet(8'(SweepChans - 3), 64, 1'b0);
      queue_packet(8'(SweepChans - 1), 32, 1'b1);
      queue_packet(8'(SweepChans - 2), 96, 1'b0);
      sweep_tails[SweepChans-2].delete();
      while (txq[SweepChans-2].size() > 1) sweep_tails[SweepChans-2].push_front(txq[SweepChans-2].pop_back());
      send_en = 1'b1;
      while (pending_records() > 0) @(posedge clk);
      send_en = 1'b0;

      // The next initialization waits for the sweep, unless the test is
      // told to skip the hold
      held_cycles = 0;
      if (!$test$plusargs("skip_init_hold")) begin
        while (sweep_busy) begin
          @(posedge clk);
          held_cycles++;
        end
      end
      $display("sweep: second initialization held %0d cycles", held_cycles);
      if (held_cycles == 0) fail("second initialization did not meet the sweep");
      pulse_init();

      // Orphaned tails are discarded, new packets delivered
      for (int c = 0; c < SweepChans; c++) begin
        while (sweep_tails[c].size() != 0) txq[c].push_back(sweep_tails[c].pop_front());
        queue_packet(8'(c), random_size(), 1'b0);
      end
      send_en = 1'b1;
    end
    drain("sweep");
    overdraw[WaitChan] = 1'b0;
    window[WaitChan]   = Window;
    credit[WaitChan]   = Window;

    // Initialization right after a sweep, with releases behind four and five
    // records that wait behind the sweep. The new limit of their channel is
    // its window less the cells it holds, and every record up to it must be
    // stored.
    ready_force = 1'b1;
    ready_mask  = '1;
    tready_pct  = 100;
    pad_pct     = 0;
    begin
      int limit;
      int waited;
      start_sweep();

      // One-cell packets, then the release, all behind the sweep
      ready_mask[StaleChan] = 1'b0;
      overdraw[StaleChan]   = 1'b1;
      od_left[StaleChan]    = Window;
      for (int k = 0; k < StaleAhead; k++) queue_packet(StaleChan, 20, 1'b0);
      txq[StaleChan].push_back(release_rec(StaleChan, 1));
      queue_packet(StaleChan, 20, 1'b0);
      txq[StaleChan].push_back(release_rec(StaleChan, 1));
      send_en = 1'b1;
      while (pending_records() > 0) @(posedge clk);
      send_en = 1'b0;
      if (!sweep_busy) fail("stale release: sweep ended before the release was checked");
      while (sweep_busy) @(posedge clk);
      pulse_init(0);

      limit = window[StaleChan] - held[StaleChan];
      od_left[StaleChan] = limit;
      $display("stale release: limit %0d after initialization, %0d cells held", limit,
               held[StaleChan]);
      for (int c = 0; c < SweepChans; c++) begin
        while (sweep_tails[c].size() != 0) txq[c].push_back(sweep_tails[c].pop_front());
      end
      for (int k = 0; k < limit; k++) queue_packet(StaleChan, 20, 1'b0);
      send_en = 1'b1;
      while (pending_records() > 0) @(posedge clk);
      repeat (30) @(posedge clk);
      ready_mask[StaleChan] = 1'b1;
      waited = 0;
      while (expq[StaleChan].size() != 0 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (expq[StaleChan].size() != 0)
        fail($sformatf("stale release: %0d of %0d beats not delivered", expq[StaleChan].size(),
                       StaleAhead + 1 + limit));
    end
    drain("stale release");
    overdraw[StaleChan] = 1'b0;
    window[StaleChan]   = Window;
    credit[StaleChan]   = Window;

    // Initialization at each of the first cycles of a busy flit stream, so
    // that it meets records in the parse register and in the check
    ready_force  = 1'b0;
    tready_pct   = 80;
    pad_pct      = 3;
    defer_model  = 1'b1;
    lost_records = 0;
    for (int d = 0; d < InitOffsets; d++) begin
      for (int p = 0; p < 30; p++) begin
        mc_chan_t c;
        c = 8'($urandom_range(0, 63));
        queue_packet(c, random_size(), $urandom_range(0, 3) == 0);
        if ($urandom_range(0, 7) == 0) queue_release(c, $urandom_range(1, Window - 1));
      end

      // Releases of other channels, one in most flits
      for (int c = 64; c < 192; c++) queue_release(8'(c), 1);
      init_delay = d;
      init_arm   = 1'b1;
      send_en    = 1'b1;
      @(posedge clk);
      while (!init_done) @(posedge clk);
      drain($sformatf("init offset %0d", d));
    end

    // Initialization at each of the first cycles after a sweep. The stream
    // starts with the sweep, so its cells wait behind it in the record FIFO
    // and still fill it when the sweep ends.
    for (int d = 0; d < SweepOffsets; d++) begin
      defer_model = 1'b0;
      for (int c = OffsetSweepBase; c < OffsetSweepBase + OffsetSweepChans; c++) begin
        queue_packet(8'(c), 96, 1'b0);
        void'(txq[c].pop_back());
      end
      send_en = 1'b1;
      while (pending_records() != 0) @(posedge clk);
      pulse_init();
      defer_model = 1'b1;
      for (int p = 0; p < 30; p++) queue_packet(8'($urandom_range(0, 63)), random_size(), 1'b0);
      send_en = 1'b1;
      repeat (2) @(posedge clk);
      if (!sweep_busy) fail("sweep offsets: no sweep after the initialization");
      while (sweep_busy) @(posedge clk);
      init_delay = d;
      init_arm   = 1'b1;
      @(posedge clk);
      while (!init_done) @(posedge clk);
      drain($sformatf("sweep offset %0d", d));
    end
    defer_model = 1'b0;
    $display("init offsets: %0d records discarded in flight, %0d pulses with the FIFO busy, %0d with the parse stage busy",
             lost_records, init_fifo_busy, init_parse_busy);
    if (lost_records == 0 || init_fifo_busy == 0 || init_parse_busy == 0)
      fail("init offsets: no initialization met records in flight");

    // Reset in mid-traffic, then a flit in the first cycle after it
    ready_force = 1'b0;
    tready_pct  = 80;
    pad_pct     = 3;
    for (int p = 0; p < 300; p++) queue_packet(8'($urandom_range(0, 63)), random_size(), 1'b0);
    repeat (400) @(posedge clk);
    send_en = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    for (int c = 0; c < int'(N); c++) begin
      txq[c].delete();
      expq[c].delete();
      held[c]   = 0;
      credit[c] = window[c];
      open_m[c] = 1'b0;
      half_m[c] = 1'b0;
    end
    relq.delete();
    dropq.delete();
    carry_valid = 1'b0;
    queue_packet(8'd5, 64, 1'b1);
    @(negedge clk);
    rst_n   = 1'b1;
    send_en = 1'b1;
    drain("reset");

    if (drops_seen != drops_expected)
      fail($sformatf("drops %0d, expected %0d", drops_seen, drops_expected));
    $display("cases: shared %0d, back-to-back %0d, forwarded %0d", cov_shared, cov_back_to_back,
             cov_forward);
    $display(
        "cases: flag beats %0d, aborted tail beats %0d, aborted halves %0d, closes for a lost record %0d",
        cov_flag, cov_tail_mark, cov_abort_half, cov_lost_close);
    $display("cases: discards %0d, releases %0d, cycles with no free cell %0d", cov_discard,
             cov_release, cov_full_cycles);
    $display("cases: cycles dropping records of two channels %0d", cov_drop_pair);
    $display("cases: records checked behind two takes %0d, behind a release event %0d",
             cov_third_credit, cov_behind_release);
    $display("cases: beats appended to a channel being read %0d, links read after their write %0d",
             cov_append_read, cov_link_follow);
    if (cov_shared == 0 || cov_flag == 0 || cov_tail_mark == 0 || cov_abort_half == 0 ||
        cov_lost_close == 0 || cov_discard == 0 ||
        cov_forward == 0 || cov_back_to_back == 0 || cov_append_read == 0 || cov_link_follow == 0 ||
        cov_drop_pair == 0 || cov_third_credit == 0 || cov_behind_release == 0)
      fail("a required case was not reached");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED seed %0d", seed);
    $finish;
  end

endmodule
