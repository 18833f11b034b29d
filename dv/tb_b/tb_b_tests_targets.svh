// =============================================================================
// tb_b_tests_targets.svh : build B latency, credit and throughput targets
// =============================================================================

localparam int unsigned LongWirePs    = 288000;
localparam int unsigned ShareWindow   = 5000;
localparam int unsigned SoloChan      = 10;
localparam int unsigned StalledFirst  = 20;
localparam int unsigned CreditBound   = 181;

// =============================================================================
// Latency behind bulk
// =============================================================================

// Latency probe, with the marker columns that fell between the measured words
// of each figure counted apart, because each one adds a cycle that the
// targets allow. On the receive side those are the columns between the
// packet's first and last lane words. A marker after the last lane word does
// not delay the packet.
task automatic latency_sample(bit [7:0] chan, output longint tx_lat, output longint rx_lat,
                              output int tx_markers, output int rx_markers);
  tb_packet p = tb_packet::make(chan, 1'b1, 64);
  longint unsigned markers_seen = env.monitor[0].markers;
  longint marker_cycles[$];
  longint arrival;
  env.source[0].push_urgent(p);
  for (int t = 0; t < 5000 && p.deliver_cycle < 0; t++) begin
    cycles(1);
    if (env.monitor[0].markers != markers_seen) begin
      marker_cycles.push_back(tb_cycle);
      markers_seen = env.monitor[0].markers;
    end
  end
  if (p.deliver_cycle < 0) tb_fail("latency packet not delivered");

  arrival    = p.sop_cycle + env.lane[0].delay;
  tx_lat     = p.eop_cycle - p.present_cycle;
  rx_lat     = p.deliver_cycle - arrival;
  tx_markers = 0;
  rx_markers = 0;
  foreach (marker_cycles[k]) begin
    if (marker_cycles[k] > p.present_cycle && marker_cycles[k] < p.eop_cycle) tx_markers++;
    if (marker_cycles[k] > p.sop_cycle && marker_cycles[k] < p.eop_cycle) rx_markers++;
  end
  $display(
      "latency probe chan %0d: TVALID %0d, accepted %0d, first flit %0d, last flit %0d, TLAST %0d, markers %0d/%0d",
      chan, p.present_cycle, p.accept_cycle, p.sop_cycle, p.eop_cycle, p.deliver_cycle, tx_markers,
      rx_markers);
endtask

// The same probe on an idle link and behind 32 bulk channels, over the
// transmit and the receive figure
task automatic test_latency_bulk();
  longint          tx_lat, rx_lat, bulk_start;
  int              tx_markers, rx_markers;
  longint          idle_tx = 0, idle_rx = 0, bulk_tx = 0, bulk_rx = 0;
  longint unsigned bulk_bytes;
  bring_up();

  // The first limits of the high channels come with the calendar sweep
  cycles(3000);
  for (int k = 0; k < 3; k++) begin
    latency_sample(8'd200, tx_lat, rx_lat, tx_markers, rx_markers);
    if (tx_lat - tx_markers > idle_tx) idle_tx = tx_lat - tx_markers;
    if (rx_lat - rx_markers > idle_rx) idle_rx = rx_lat - rx_markers;
    cycles(300);
  end

  send_bulk(3000, BulkFirst, BulkChans, 256);
  cycles(2000);
  bulk_bytes = env.monitor[0].user_bytes;
  bulk_start = tb_cycle;
  for (int k = 0; k < 10; k++) begin
    latency_sample(8'd200, tx_lat, rx_lat, tx_markers, rx_markers);
    if (tx_lat - tx_markers > bulk_tx) bulk_tx = tx_lat - tx_markers;
    if (rx_lat - rx_markers > bulk_rx) bulk_rx = rx_lat - rx_markers;
    if (env.source[0].pending_count < 100) tb_fail("bulk traffic ran out during the probes");
    cycles(150 + $urandom % 50);
  end

  $display("latency packet: transmit idle %0d, behind bulk %0d, receive idle %0d, behind bulk %0d cycles",
           idle_tx, bulk_tx, idle_rx, bulk_rx);
  $display("bulk load during the probes: %0.1f %% of payload",
           100.0 * real'(env.monitor[0].user_bytes - bulk_bytes) /
           (real'(PayBytes) * real'(tb_cycle - bulk_start)));
  if (idle_tx > 8) tb_fail($sformatf("idle transmit latency %0d cycles is no baseline", idle_tx));
  if (idle_rx > 12) tb_fail($sformatf("idle receive latency %0d cycles is no baseline", idle_rx));
  measure("b_latency_extra_behind_bulk_tx", real'(bulk_tx - idle_tx), "cycles", 2.0, 1);
  measure("b_latency_extra_behind_bulk_rx", real'(bulk_rx - idle_rx), "cycles", 2.0, 1);
  finish_test();
endtask

// =============================================================================
// Credit return after a NAK
// =============================================================================

// Eight channels hold one stalled packet each. A corrupted idle flit draws a
// NAK, and the consumers resume when the bad lane word enters mc_top_rx, so
// that the freed cells meet the NAK request in the framer.
task automatic credit_round_after_nak(int unsigned first);
  int unsigned naks_before = sb_seen.nak_cycles.size();
  int unsigned hits_before = env.lane[0].corrupt_done;
  longint arrival;
  for (int c = first; c < first + 8; c++) begin
    env.sink[1].set_mode(c, CR_STALLED);
    env.source[0].push(tb_packet::make(8'(c), 1'b0, 64));
  end
  cycles(1500);

  env.lane[0].word_min = 1;
  env.lane[0].corrupt_idle_count = 1;
  for (int t = 0; t < 2000 && env.lane[0].corrupt_done == hits_before; t++) cycles(1);
  if (env.lane[0].corrupt_done == hits_before) tb_fail("no idle flit corrupted");
  arrival = env.lane[0].corrupt_cycles[$] + env.lane[0].delay;
  while (tb_cycle < arrival) cycles(1);

  for (int c = first; c < first + 8; c++) begin
    env.sink[1].watch[c] = 1;
    env.sink[1].watch_base_cells[c] = env.sink[1].cells_freed[c];
    env.sink[1].watch_base_limit[c] = env.monitor[0].limit_abs[c];
  end
  env.sink[1].credit_wire = env.monitor[0];
  for (int c = first; c < first + 8; c++) env.sink[1].set_mode(c, CR_READY);
  cycles(1500);

  for (int c = first; c < first + 8; c++) env.sink[1].watch[c] = 0;
  if (env.monitor[0].watches.size() != 0)
    tb_fail($sformatf("%0d freed cells never reached a frame", env.monitor[0].watches.size()));
  if (sb_seen.nak_cycles.size() != naks_before + 1)
    tb_fail($sformatf("%0d NAK frames for one corrupted flit", sb_seen.nak_cycles.size() - naks_before));
  $display("[%0d] NAK frame at the pins %0d cycles after the bad lane word entered mc_top_rx",
           tb_cycle, sb_seen.nak_cycles[$] - arrival);
endtask

// The bound is the build B return path, taken at the sideband pins of
// mc_top_tx with no board wire
task automatic test_credit_after_nak();
  longint credit_max = 0;
  sideband_clock_from_seed();
  sb_wire_ps = 0;
  bring_up();
  report_sideband_clock();
  for (int round = 0; round < 4; round++) credit_round_after_nak(10 + 8 * round);
  foreach (env.monitor[0].credit_samples[i])
    if (env.monitor[0].credit_samples[i] > credit_max)
      credit_max = env.monitor[0].credit_samples[i];
  $display("%0d credit return samples after 4 NAKs", env.monitor[0].credit_samples.size());
  if (env.monitor[0].credit_samples.size() < 32) tb_fail("too few credit return samples");
  check_count(InstTx, EvNakRx, 4, "nak_rx");
  measure("b_credit_after_nak_freed_cell_to_frame_at_tx_pins", real'(credit_max), "cycles",
          real'(CreditBound), 1);
  finish_test();
endtask

// =============================================================================
// Throughput
// =============================================================================

function automatic longint unused_credit(int unsigned chan);
  return env.monitor[0].limit_abs[chan] - env.monitor[0].consumed_abs[chan];
endfunction

// Payload share of 256-byte packets on the 32 bulk channels, after the load
// has settled
task automatic bulk_share(string name);
  longint unsigned bytes_start, records_start, frames_start, updates_start[BulkChans];
  longint start;
  longint window_sum = 0, held_sum = 0, unused_sum = 0;
  int unsigned samples = 0;
  real ratio, records_per_cycle, updates_per_chan;
  send_bulk(1800, BulkFirst, BulkChans, 256);
  cycles(3000);
  bytes_start = env.monitor[0].user_bytes;
  records_start = env.monitor[0].records;
  frames_start = sb_seen.normal;
  foreach (updates_start[k]) updates_start[k] = sb_seen.chan_updates[BulkFirst+k];
  start = tb_cycle;

  // Credit the bulk channels hold, from the limits that reached mc_top_tx
  while (tb_cycle - start < ShareWindow) begin
    cycles(100);
    samples++;
    for (int c = BulkFirst; c < BulkFirst + BulkChans; c++) begin
      longint freed = longint'(env.model.rx_bytes[0][c] / CellBytes);
      window_sum += env.monitor[0].limit_abs[c] - freed;
      held_sum   += env.monitor[0].consumed_abs[c] - freed;
      unused_sum += unused_credit(c);
    end
  end

  if (env.source[0].pending_count < BulkChans) tb_fail("offered load ran out in the window");
  ratio = 100.0 * real'(env.monitor[0].user_bytes - bytes_start) /
          (real'(PayBytes) * real'(tb_cycle - start));
  records_per_cycle = real'(env.monitor[0].records - records_start) / real'(tb_cycle - start);
  updates_per_chan = 0.0;
  foreach (updates_start[k])
    updates_per_chan += real'(sb_seen.chan_updates[BulkFirst+k] - updates_start[k]) / BulkChans;
  $display("bulk: %0.2f records per cycle, window %0.1f cells (held %0.1f, unused %0.1f), credit loop %0.1f cycles",
           records_per_cycle, real'(window_sum) / samples, real'(held_sum) / samples,
           real'(unused_sum) / samples, real'(window_sum) / samples / records_per_cycle);
  $display("bulk: %0d normal frames, %0.1f updates per channel, one every %0.1f cycles",
           sb_seen.normal - frames_start, updates_per_chan,
           real'(tb_cycle - start) / updates_per_chan);
  sb_seen.report();
  $display("wire: flits %0d data %0d replayed %0d idle %0d", env.monitor[0].flits,
           env.monitor[0].data_flits, env.monitor[0].replayed_flits, env.monitor[0].idle_flits);
  measure(name, ratio, "percent", 92.0, 0);
endtask

// The wire and PHY round trip of 192 cycles is split evenly, 96 cycles of
// lane delay and 288 ns of sideband wire
task automatic test_throughput();
  sb_wire_ps = LongWirePs;
  bring_up();
  bulk_share("throughput_b");
  finish_test();
endtask

// One channel runs alone at full rate, then idles past the release interval
// and a round trip before the bulk load starts
task automatic test_throughput_after_burst();
  longint unsigned bytes_start;
  longint start;
  sb_wire_ps = LongWirePs;
  bring_up();

  send_bulk(800, SoloChan, 1, 256);
  cycles(2000);
  bytes_start = env.monitor[0].user_bytes;
  start = tb_cycle;
  cycles(2000);
  $display("burst: %0.1f %% of payload from cycle %0d to %0d, chan %0d unused %0d",
           100.0 * real'(env.monitor[0].user_bytes - bytes_start) /
           (real'(PayBytes) * real'(tb_cycle - start)), start, tb_cycle, SoloChan,
           unused_credit(SoloChan));
  drain(100000);

  cycles(2500);
  $display("after idle: chan %0d unused %0d, %0d release records", SoloChan,
           unused_credit(SoloChan), env.monitor[0].releases);
  bulk_share("throughput_b_after_burst");
  finish_test();
endtask

task automatic test_throughput_one();
  longint unsigned bytes_start;
  longint start;
  real ratio;
  sb_wire_ps = LongWirePs;
  bring_up();
  send_bulk(1800, SoloChan, 1, 256);
  cycles(3000);
  bytes_start = env.monitor[0].user_bytes;
  start = tb_cycle;
  cycles(ShareWindow);
  if (env.source[0].pending[SoloChan].size() == 0) tb_fail("offered load ran out in the window");
  ratio = 100.0 * real'(env.monitor[0].user_bytes - bytes_start) /
          (real'(PayBytes) * real'(tb_cycle - start));
  $display("chan %0d unused credit %0d cells at the end of the window", SoloChan,
           unused_credit(SoloChan));
  measure("throughput_b_one", ratio, "percent", 92.0, 0);
  finish_test();
endtask

// Two consumers stall with 256 single-beat packets queued on each, and the
// bulk load starts once their held cells stop growing
task automatic test_throughput_stalled();
  longint held, total, last_total = -1;
  int unsigned flat = 0;
  sb_wire_ps = LongWirePs;
  bring_up();

  // Single-beat packets keep the source from waiting inside a stalled packet
  for (int s = 0; s < 2; s++) begin
    env.sink[1].set_mode(StalledFirst + s, CR_STALLED);
    send_bulk(256, StalledFirst + s, 1, 64);
  end

  for (int t = 0; t < 80 && flat < 4; t++) begin
    cycles(500);
    total = env.monitor[0].consumed_abs[StalledFirst] + env.monitor[0].consumed_abs[StalledFirst+1];
    flat = total == last_total ? flat + 1 : 0;
    last_total = total;
  end
  for (int s = 0; s < 2; s++) begin
    held = env.monitor[0].consumed_abs[StalledFirst+s];
    $display("[%0d] chan %0d holds %0d cells, limit %0d", tb_cycle, StalledFirst + s, held,
             env.monitor[0].limit_abs[StalledFirst+s]);
  end

  bulk_share("throughput_b_stalled");
  env.sink[1].all_ready();
  finish_test();
endtask
