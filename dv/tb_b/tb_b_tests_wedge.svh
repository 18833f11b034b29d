// =============================================================================
// tb_b_tests_wedge.svh : staging wedge, handshake loop and orphan tails
// =============================================================================

localparam bit [11:0] RegReleaseIdle = 12'h034;

// =============================================================================
// Interleaving source
// =============================================================================

// env.source[0] stays on one packet until its last beat, so a channel that
// runs out of room in mid-packet would hold the port for good. This source
// picks a channel for every beat instead, as Interface Specification section
// 1.2 allows. It presents a beat of channel c only when tx_chan_ready[c] was
// high in the cycle before, and env.source[0] (held) still does the handshake
// and the model calls. With interleave_stay set it keeps to the channel of
// the last beat while that channel is ready, so that beats of one channel
// follow back to back.
bit          interleave_on;
bit          interleave_stay;
tb_packet    interleave_queue   [256][$];
tb_packet    interleave_packet  [256];
int unsigned interleave_beat    [256];
bit          interleave_held;
int unsigned interleave_chan;
int unsigned interleave_next;

function automatic void interleave_push(tb_packet p);
  env.source[0].check_chan(p);
  p.dir = 0;
  interleave_queue[p.chan].push_back(p);
endfunction

function automatic bit interleave_idle();
  if (interleave_held) return 0;
  for (int c = 0; c < 256; c++)
    if (interleave_packet[c] != null || interleave_queue[c].size() > 0) return 0;
  return 1;
endfunction

// Called at every rising edge after env.step, with the ready bits of the
// cycle that ends there
function automatic void interleave_step(bit [255:0] ready);
  tb_axis_source source = env.source[0];
  if (!interleave_on) return;
  source.hold = 1;

  // Beat taken at this edge
  if (interleave_held && !source.tvalid) begin
    if (source.current == null) interleave_packet[interleave_chan] = null;
    else interleave_beat[interleave_chan] = source.beat_index;
    interleave_held = 0;
  end
  if (interleave_held) return;

  // Next beat, round robin over the ready channels with data
  for (int i = 0; i < 256; i++) begin
    int unsigned c = ((interleave_stay ? interleave_chan : interleave_next) + i) % 256;
    if (!ready[c]) continue;
    if (interleave_packet[c] == null) begin
      if (interleave_queue[c].size() == 0) continue;
      interleave_packet[c] = interleave_queue[c].pop_front();
      interleave_beat[c]   = 0;
    end
    source.current         = interleave_packet[c];
    source.beat_index      = interleave_beat[c];
    source.first_presented = interleave_beat[c] != 0;
    source.fill_beat();
    source.tvalid   = 1;
    interleave_held = 1;
    interleave_chan = c;
    interleave_next = (c + 1) % 256;
    return;
  end
endfunction

// =============================================================================
// Credited channel behind channels without credit
// =============================================================================

localparam int unsigned WedgeChan      = 128;
localparam int unsigned WedgeChanResv  = 64;
localparam int unsigned WedgePackets   = 10;
localparam int unsigned WedgeBytes     = 200;
localparam int unsigned WedgeFillTime  = 4000;

// Ten packets of 200 bytes are 40 input beats and 40 records, within the
// window of 64 cells, so no credit round trip is needed. At most 40 beats in,
// 20 flits, the latency targets of 8 and 12 cycles, the lane delay of 96 and
// 40 beats out add up to 216 cycles. The bound also covers the beat of
// another channel held at the port and the round robin among channels that
// are still ready.
localparam int unsigned WedgeBound     = 1000;

// mc_top_rx gives every channel but WedgeChan a reservation and a cap of
// zero, with SHARE_SHIFT at 15 so that no channel borrows. LINK_EN is held
// low meanwhile, because CHAN_RESV takes writes only while not active.
task automatic wedge_bring_up();
  bit [31:0] value;
  env.rst_n[InstTx] = 0;
  env.rst_n[InstRx] = 0;
  sb_rst_n    = 1'b0;
  sb_rx_rst_n = 1'b0;
  env.lane[0].restart_lock(tb_cycle);
  cycles(20);
  env.rst_n[InstTx] = 1;
  env.rst_n[InstRx] = 1;
  sb_rst_n    = 1'b1;
  sb_rx_rst_n = 1'b1;
  apb_write(InstRx, RegCtrl, 32'h0);

  apb_write(InstRx, RegShareShift, 15);
  for (int c = 0; c < N; c++) begin
    apb_write(InstRx, RegChanSel, c);
    if (c == WedgeChan) begin
      apb_write(InstRx, RegChanResv, WedgeChanResv);
      cycles(WedgeChanResv + 8);
      apb_read(InstRx, RegChanResv, value);
      if (value != WedgeChanResv) tb_fail($sformatf("chan %0d CHAN_RESV reads %0d", c, value));
    end else begin
      apb_write(InstRx, RegChanResv, 0);
      apb_write(InstRx, RegChanCap, 0);
      cycles(4);
      apb_read(InstRx, RegChanResv, value);
      if (value != 0) tb_fail($sformatf("chan %0d CHAN_RESV reads %0d", c, value));
    end
  end
  $display("[%0d] reservations set, LINK_EN of mc_top_rx set", tb_cycle);

  // A keeps the idle credit of WedgeChan
  apb_write(InstTx, RegReleaseIdle, 32'hFFFF);
  apb_write(InstRx, RegCtrl, 32'h1);
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

task automatic test_chan_wedge();
  tb_packet wedge[$];
  longint push_cycle, stuck_since = -1;
  int unsigned credited = 0, delivered;
  bit [31:0] value;

  wedge_bring_up();
  for (int c = 0; c < N; c++)
    if (c != WedgeChan && env.monitor[0].limit_abs[c] > 0) credited++;
  $display("[%0d] %0d other channels hold credit after link-up, chan %0d limit %0d", tb_cycle,
           credited, WedgeChan, env.monitor[0].limit_abs[WedgeChan]);

  // Fill from every channel without credit
  interleave_on   = 1;
  interleave_stay = 1;
  for (int k = 0; k < 3; k++)
    for (int c = 0; c < N; c++)
      if (c != WedgeChan) interleave_push(tb_packet::make(8'(c), 1'b0, 64 + $urandom % 193));
  for (int t = 0; t < WedgeFillTime; t++) begin
    cycles(1);
    if (s_tready) stuck_since = -1;
    else if (stuck_since < 0) stuck_since = tb_cycle;
    if (t % 500 == 499)
      $display("[%0d] beats accepted %0d, s_tready %b, ready channels %0d", tb_cycle,
               env.source[0].beats_accepted, s_tready, $countones(tx_chan_ready));
  end

  // Credited, empty channel
  if (!tx_chan_ready[WedgeChan])
    tb_fail($sformatf("chan %0d holds no cell and reads not ready", WedgeChan));
  for (int k = 0; k < WedgePackets; k++) begin
    tb_packet p = tb_packet::make(8'(WedgeChan), 1'b0, WedgeBytes);
    wedge.push_back(p);
    interleave_push(p);
  end
  push_cycle = tb_cycle;
  delivered  = 0;
  while (delivered < WedgePackets && tb_cycle - push_cycle <= WedgeBound) begin
    cycles(1);
    if (s_tready) stuck_since = -1;
    else if (stuck_since < 0) stuck_since = tb_cycle;
    delivered = 0;
    foreach (wedge[k]) if (wedge[k].deliver_cycle >= 0) delivered++;
  end
  if (delivered < WedgePackets) begin
    $display("beats accepted %0d, last at cycle %0d, source holds chan %0d",
             env.source[0].beats_accepted, env.source[0].last_accept_cycle, interleave_chan);
    tb_fail($sformatf(
            "chan %0d: %0d of %0d packets delivered within %0d cycles, s_tready low since cycle %0d",
            WedgeChan, delivered, WedgePackets, WedgeBound, stuck_since));
  end
  $display("[%0d] chan %0d: last packet delivered %0d cycles after the push", tb_cycle, WedgeChan,
           wedge[$].deliver_cycle - push_cycle);

  // The channels without credit keep their packets, so the run ends here
  check_count(InstRx, EvRecDrop, 0, "rec_drop");
  read_count(InstRx, EvSeqErr, value);
  if (value != 0) tb_fail($sformatf("mc_top_rx seq_err count %0d", value));
  $display("TEST PASSED %s seed %0d cycles %0d", test_name, seed, tb_cycle);
  $finish;
endtask

// =============================================================================
// Handshake loop after a retrain request, a reset and a lock loss
// =============================================================================

// One retrain request costs one round (Link Protocol chapter, section 6.2),
// so each event may retrain each top once
localparam int unsigned LoopRetrainsPerEvent = 1;
localparam int unsigned LoopQuietCycles      = 20000;

// The event times are absolute cycles and can be moved with plusargs
// (+loop_retrain_at, +loop_reset_at, +loop_lock_at, +loop_lock_len,
// +loop_retrain_inst, +loop_lane, +loop_retrain_delay). The link first
// carries flits at cycle 1,564, and the retrain request lands 26 cycles
// later, while the last exchange words of mc_top_tx are still on the lanes.
int unsigned loop_retrain_at    = 1590;
int unsigned loop_reset_at      = 6000;
int unsigned loop_lock_at       = 8000;
int unsigned loop_lock_len      = 300;
int unsigned loop_retrain_inst  = InstRx;
int unsigned loop_lane          = 7;
int unsigned loop_retrain_delay = 26;

task automatic loop_plusargs();
  void'($value$plusargs("loop_retrain_at=%d", loop_retrain_at));
  void'($value$plusargs("loop_reset_at=%d", loop_reset_at));
  void'($value$plusargs("loop_lock_at=%d", loop_lock_at));
  void'($value$plusargs("loop_lock_len=%d", loop_lock_len));
  void'($value$plusargs("loop_retrain_inst=%d", loop_retrain_inst));
  void'($value$plusargs("loop_lane=%d", loop_lane));
  void'($value$plusargs("loop_retrain_delay=%d", loop_retrain_delay));
  void'($value$plusargs("sb_phase_ps=%d", sb_phase_ps));
  sb_half_ps = 4000;
  report_sideband_clock();
endtask

task automatic wait_until(longint cycle);
  while (tb_cycle < cycle) cycles(1);
endtask

// Link up after the events, then traffic and a quiet time. Each top may
// retrain at most LoopRetrainsPerEvent times per event that reached it.
task automatic loop_check(int unsigned events);
  bit [31:0] retrains[2], after[2], value;
  wait_link_up(100000);
  model_progress();
  send_random(400, 0, 64, 1, 1024, 10);
  drain(200000);
  for (int i = 0; i < 2; i++) read_count(i, EvRetrain, retrains[i]);
  $display("[%0d] traffic drained, retrains at mc_top_tx %0d, at mc_top_rx %0d", tb_cycle,
           retrains[InstTx], retrains[InstRx]);
  cycles(LoopQuietCycles);
  for (int i = 0; i < 2; i++) read_count(i, EvRetrain, after[i]);
  if (after[InstTx] != retrains[InstTx] || after[InstRx] != retrains[InstRx])
    tb_fail($sformatf("retrains without a cause: %0d at mc_top_tx and %0d at mc_top_rx in %0d quiet cycles",
                      after[InstTx] - retrains[InstTx], after[InstRx] - retrains[InstRx],
                      LoopQuietCycles));
  if (after[InstTx] > LoopRetrainsPerEvent * events || after[InstRx] > LoopRetrainsPerEvent * events)
    tb_fail($sformatf("%0d retrains at mc_top_tx and %0d at mc_top_rx for %0d events",
                      after[InstTx], after[InstRx], events));
  for (int i = 0; i < 2; i++) begin
    apb_read(i, RegStatus, value);
    if (value[2:0] != StateActive) tb_fail($sformatf("inst %0d ends in state %0d", i, value[2:0]));
  end
endtask

// Retrain request in the quiet time of mc_top_tx, core reset of mc_top_rx
// and lock lost on one lane, with the sideband at exactly 125 MHz
task automatic test_handshake_loop();
  tb_apb_req first_apb;
  tb_packet first_packet;
  tb_apb_req request;
  loop_plusargs();
  $display("retrain request at %0d on %s, core reset of mc_top_rx at %0d, lane %0d lost from %0d for %0d cycles",
           loop_retrain_at, loop_retrain_inst == InstTx ? "mc_top_tx" : "mc_top_rx", loop_reset_at,
           loop_lane, loop_lock_at, loop_lock_len);
  env.rst_n[InstTx] = 0;
  env.rst_n[InstRx] = 0;
  sb_rst_n    = 1'b0;
  sb_rx_rst_n = 1'b0;
  env.lane[0].restart_lock(tb_cycle);
  cycles(20);
  env.rst_n[InstTx] = 1;
  env.rst_n[InstRx] = 1;
  sb_rst_n    = 1'b1;
  sb_rx_rst_n = 1'b1;

  fork
    begin
      wait_until(loop_retrain_at);
      $display("[%0d] CTRL.RETRAIN written", tb_cycle);
      request = env.apb[loop_retrain_inst].post(1, RegCtrl, 32'h3);
      apb_wait(request);
    end
    begin
      wait_until(loop_reset_at);
      reset_core(InstRx, 30, first_apb, first_packet);
    end
    begin
      wait_until(loop_lock_at);
      $display("[%0d] block lock lost on lane %0d", tb_cycle, loop_lane);
      env.lane[0].kill(loop_lane);
      cycles(loop_lock_len);
      env.lane[0].restore(loop_lane);
      $display("[%0d] block lock back on lane %0d", tb_cycle, loop_lane);
    end
  join

  // Three events, and mc_top_rx counts from its reset
  loop_check(3);
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// CTRL.RETRAIN of mc_top_rx written as soon as the link is back after a loss
// of lock under traffic
task automatic test_handshake_loop_lock();
  longint prior, lost;
  loop_plusargs();
  bring_up();
  send_random(300, 0, 64, 1, 1024, 10);
  cycles(2000);
  prior = env.monitor[0].activations;
  lost  = tb_cycle;
  $display("[%0d] block lock lost on lane %0d", tb_cycle, loop_lane);
  env.lane[0].kill(loop_lane);
  cycles(loop_lock_len);
  env.lane[0].restore(loop_lane);
  while (env.monitor[0].activations <= prior) begin
    if (tb_cycle - lost > 100000) tb_fail("link not back after the loss of lock");
    cycles(1);
  end
  cycles(loop_retrain_delay);
  $display("[%0d] link back, CTRL.RETRAIN written", tb_cycle);
  apb_write(loop_retrain_inst, RegCtrl, 32'h3);
  loop_check(2);
  finish_test();
endtask

// =============================================================================
// Orphan tails after a core reset of mc_top_rx
// =============================================================================

localparam int unsigned OrphanFirst    = 10;
localparam int unsigned OrphanChans    = 6;
localparam int unsigned OrphanBytes    = 3000;
localparam int unsigned OrphanNew      = 20;

// Six long packets are open on the wire when mc_top_rx alone is reset. A
// sends their remaining records without SOP, which mc_top_rx discards, and
// then new packets. No error-free flit may be refused, so no NAK frame, no
// replay and no seq_err may appear.
task automatic test_orphan_tails();
  tb_apb_req first_apb;
  tb_packet first_packet;
  tb_packet fresh[$];
  int unsigned open_count;
  int unsigned naks_before;
  longint unsigned discards_before;
  longint start;
  bit [31:0] value;

  // Beats rotate over the six channels, so that all six are open at once
  bring_up();
  interleave_on = 1;
  for (int c = OrphanFirst; c < OrphanFirst + OrphanChans; c++)
    interleave_push(tb_packet::make(8'(c), 1'b0, OrphanBytes));

  // All six open on the wire
  start = tb_cycle;
  do begin
    cycles(1);
    open_count = 0;
    for (int c = OrphanFirst; c < OrphanFirst + OrphanChans; c++)
      if (env.monitor[0].wire_pkt[c] != null) open_count++;
    if (tb_cycle - start > 5000) tb_fail("the six packets were never open together on the wire");
  end while (open_count < OrphanChans);
  cycles(40);
  $display("[%0d] %0d packets open on the wire", tb_cycle, open_on_wire());

  naks_before = sb_seen.nak_cycles.size();
  discards_before = env.monitor[0].tail_discards;
  reset_core(InstRx, 40, first_apb, first_packet);
  for (int k = 0; k < OrphanNew; k++) begin
    tb_packet p = tb_packet::make(8'(OrphanFirst + k % OrphanChans), 1'b0, 64 + $urandom % 1437);
    fresh.push_back(p);
    interleave_push(p);
  end
  wait_link_up(100000);
  start = tb_cycle;
  while (!interleave_idle()) begin
    if (tb_cycle - start > 100000) tb_fail("the new packets were not taken");
    cycles(16);
  end
  drain(200000);
  cycles(500);

  $display("orphan records discarded on the wire %0d, NAK frames at mc_top_tx %0d",
           env.monitor[0].tail_discards - discards_before, sb_seen.nak_cycles.size() - naks_before);
  if (env.monitor[0].tail_discards == discards_before)
    tb_fail("no record without SOP reached mc_top_rx after the reset");
  if (sb_seen.nak_cycles.size() != naks_before)
    tb_fail($sformatf("%0d NAK frames after the reset of mc_top_rx, first at cycle %0d",
                      sb_seen.nak_cycles.size() - naks_before, sb_seen.nak_cycles[naks_before]));
  foreach (fresh[k])
    if (fresh[k].deliver_cycle < 0)
      tb_fail($sformatf("new packet %0d on chan %0d not delivered", k, fresh[k].chan));
  check_count(InstTx, EvNakRx, 0, "nak_rx");
  check_count(InstTx, EvReplay, 0, "replay");
  check_count(InstRx, EvNakTx, 0, "nak_tx");
  check_count(InstRx, EvSeqErr, 0, "seq_err");
  apb_read(InstRx, RegIntStatus, value);
  if (value[IntSeqErr]) tb_fail($sformatf("mc_top_rx INT_STATUS %h holds SEQ_ERR", value));
  apb_read(InstRx, RegErrLog, value);
  if (value[31] && value[26:24] == 3'(IntSeqErr))
    tb_fail($sformatf("mc_top_rx ERR_LOG %h holds SEQ_ERR", value));
  check_first_access(first_apb, first_packet);
  finish_test();
endtask
