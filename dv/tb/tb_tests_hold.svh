// =============================================================================
// tb_tests_hold.svh : stalled consumers beside bulk and ready channels
// =============================================================================

`include "tb_hold_rule.svh"

// The credit loop of build A is the 192-cycle wire and PHY round trip, the
// transmit latency of 8 cycles, the receive latency of 12 cycles and the
// 12 cycles from a freed cell to its credit in a header
localparam int unsigned HoldLoopA        = 192 + 8 + 12 + 12;

// A packet of the ready channel after the retrain waits at most for the
// limits that initialization queues for all 256 channels in channel order,
// two to a header (128 cycles), the wire back to A (96), its grant and
// transmit latency (8), the wire to B (96), the abort sweep of at most one
// cycle per channel (256) and the receive latency (12)
localparam int unsigned HoldBoundA       = 128 + 96 + 8 + 96 + 256 + 12;
localparam bit [7:0]    HoldReadyChan    = 8'd255;
localparam int unsigned HoldReadyPackets = 16;
localparam int unsigned HoldReadyMaxLen  = 4 * CellBytes;
localparam int unsigned HoldFillMargin   = 64;

bit          hold_credit_fault;

// =============================================================================
// Credit limits on the wire
// =============================================================================

// Records of A to B never pass the limit that B advertised for the channel,
// checked in every cycle in which both directions are in one epoch
task automatic watch_hold_credit();
  tb_wire_monitor mon = env.monitor[0];
  forever begin
    cycles(1);
    if (hold_credit_fault || !mon.paired()) continue;
    for (int c = 0; c < 256; c++)
      if (mon.consumed_abs[c] > mon.limit_abs[c]) begin
        defer_fail($sformatf("epoch %0d chan %0d: %0d records sent against a limit of %0d",
                             mon.epoch, c, mon.consumed_abs[c], mon.limit_abs[c]));
        hold_credit_fault = 1;
      end
  end
endtask

// =============================================================================
// reinit_open_hold
// =============================================================================

// Every consumer of B but that of channel 255 is stalled, and A fills the
// windows with open packets. A is then reset, so B's initialization must
// close every open packet while the buffer is full, and channel 255 must
// deliver each packet of the new epoch within the bound.
task automatic test_reinit_open_hold();
  tb_apb_req first_apb;
  tb_packet first_packet;
  longint start, advertised = 0, worst = 0;
  longint last_records = -1;
  int unsigned flat = 0;
  fork
    watch_hold_credit();
  join_none
  bring_up();

  // Load
  init_feed(0);
  for (int c = 0; c < HoldReadyChan; c++) env.sink[1].set_mode(c, CR_STALLED);
  start = tb_cycle;
  while (open_on_wire(0) < ReinitOpenMin || flat < FlatPolls) begin
    longint records = range_records(0, HoldReadyChan);
    if (tb_cycle - start > 40000)
      tb_fail($sformatf("%0d packets open on the wire after 40000 cycles, expected %0d",
                        open_on_wire(0), ReinitOpenMin));
    feed_range(0, 0, HoldReadyChan, ReinitMinLen, ReinitMaxLen);
    flat = records == last_records ? flat + 1 : 0;
    last_records = records;
    cycles(100);
  end
  for (int c = 0; c < 256; c++) advertised += env.monitor[0].limit_abs[c];
  $display("[%0d] %0d packets open on the wire, %0d records held, %0d cells advertised", tb_cycle,
           open_on_wire(0), range_records(0, HoldReadyChan), advertised);
  if (advertised + HoldFillMargin < CFG_A.rx_cells)
    tb_fail($sformatf("windows of %0d cells do not fill the %0d cells of the buffer", advertised,
                      CFG_A.rx_cells));

  // Retrain with the buffer full
  withdraw_pending(0);
  reset_instance(0, 20, first_apb, first_packet);
  wait_link_up(200000);

  // One packet of the ready channel at a time, each within its reservation
  for (int k = 0; k < HoldReadyPackets; k++) begin
    tb_packet p = tb_packet::make(HoldReadyChan, 1'b0, 1 + $urandom % HoldReadyMaxLen);
    env.source[0].push(p);
    start = tb_cycle;
    while (p.deliver_cycle < 0 && tb_cycle - start <= HoldBoundA) cycles(1);
    if (p.deliver_cycle < 0)
      tb_fail($sformatf("chan %0d packet %0d of %0d bytes not delivered %0d cycles after cycle %0d (bound %0d): accepted %0d, limit %0d, sent %0d, B sweep busy %0d",
                        HoldReadyChan, k, p.len, tb_cycle - start, start, HoldBoundA,
                        p.accept_cycle, env.monitor[0].limit_abs[HoldReadyChan],
                        env.monitor[0].consumed_abs[HoldReadyChan], b_sweep_busy));
    if (p.deliver_cycle - start > worst) worst = p.deliver_cycle - start;
  end
  measure("reinit_open_hold_ready_delivery", real'(worst), "cycles", real'(HoldBoundA), 1);

  env.sink[1].all_ready();
  send_every_channel();
  drain_reported("after the stalls");
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// =============================================================================
// stalled_2, stalled_8 and stalled_64
// =============================================================================

// Cells taken at the source and not yet on the wire, per group, and the beat
// the source presents
function automatic void report_staging(int unsigned dir, int unsigned stalled, bit tready);
  longint stalled_cells = 0, bulk_cells = 0;
  tb_axis_source src = env.source[dir];
  for (int s = 0; s < stalled; s++)
    stalled_cells += 2 * env.model.tx_packets[dir][HoldStallFirst+s] -
                     env.monitor[dir].consumed_abs[HoldStallFirst+s];
  for (int c = BulkFirstChan; c < BulkFirstChan + BulkChans; c++)
    bulk_cells += 8 * env.model.tx_packets[dir][c] - env.monitor[dir].consumed_abs[c];
  $display("dir %0d: staged cells of the stalled channels about %0d, of the bulk channels about %0d, source %s tvalid %0d s_axis_tready %0d",
           dir, stalled_cells, bulk_cells, src.current == null ? "idle" : src.current.describe(),
           src.tvalid, tready);
endfunction

// Stalled channels of both directions, from channel 128 on, each get more
// single-beat packets than the receive and staging buffers hold together.
// Once their windows stop growing, 32 bulk channels run 256-byte packets and
// must reach 90% of the payload share that their window allows.
task automatic run_stalled_bulk(int unsigned stalled);
  longint unsigned bytes_start[2];
  longint records_start[2];
  longint window_sum[2] = '{0, 0};
  longint held[2] = '{0, 0};
  longint last_total = -1, start;
  int unsigned flat = 0, not_ready[2] = '{0, 0}, samples = 0;
  int unsigned model_window = bulk_window(CFG_A.rx_cells, N, stalled);
  real allowed = window_rate_pct(model_window, HoldLoopA);
  real ratio[2];
  bring_up();

  // Stalled load
  for (int i = 0; i < 2; i++)
    for (int s = 0; s < stalled; s++) begin
      env.sink[i].set_mode(HoldStallFirst + s, CR_STALLED);
      for (int k = 0; k < HoldStallCells / 2; k++)
        env.source[1-i].push(tb_packet::make(8'(HoldStallFirst + s), 1'b0, HoldStallLen));
    end
  for (int t = 0; t < 40000 / 500 && flat < 4; t++) begin
    longint total = 0;
    cycles(500);
    for (int d = 0; d < 2; d++)
      for (int s = 0; s < stalled; s++) total += env.monitor[d].consumed_abs[HoldStallFirst+s];
    flat = total == last_total ? flat + 1 : 0;
    last_total = total;
  end
  if (flat < 4) tb_fail("stalled windows still growing after 40000 cycles");
  for (int d = 0; d < 2; d++) begin
    for (int s = 0; s < stalled; s++) held[d] += env.monitor[d].consumed_abs[HoldStallFirst+s];
    $display("[%0d] dir %0d: %0d stalled channels hold %0d cells", tb_cycle, d, stalled, held[d]);
  end

  // Bulk load and window
  for (int k = 0; k < 1800; k++)
    for (int i = 0; i < 2; i++)
      env.source[i].push(tb_packet::make(8'(BulkFirstChan + k % BulkChans), 1'b0, 256));
  cycles(3000);
  for (int d = 0; d < 2; d++) begin
    bytes_start[d]   = env.monitor[d].user_bytes;
    records_start[d] = env.monitor[d].records;
  end
  start = tb_cycle;
  for (int t = 0; t < 5000 / 100; t++) begin
    cycles(100);
    samples++;
    for (int d = 0; d < 2; d++)
      for (int c = BulkFirstChan; c < BulkFirstChan + BulkChans; c++) begin
        window_sum[d] += env.monitor[d].limit_abs[c] - longint'(env.model.rx_bytes[d][c] / CellBytes);
        if (!tx_chan_ready[d][c]) not_ready[d]++;
      end
  end
  for (int d = 0; d < 2; d++) begin
    if (bulk_pending(d) < BulkChans) tb_fail("offered load ran out in the window");
    ratio[d] = 100.0 * real'(env.monitor[d].user_bytes - bytes_start[d]) /
               (real'(PayBytes) * real'(tb_cycle - start));
    $display("bulk dir %0d: window %0.1f cells (share rule %0d), %0.2f records per cycle, tx_chan_ready low in %0.1f %% of samples",
             d, real'(window_sum[d]) / samples, model_window,
             real'(env.monitor[d].records - records_start[d]) / real'(tb_cycle - start),
             100.0 * real'(not_ready[d]) / real'(BulkChans * samples));
  end
  $display("stalled_%0d: bulk window %0d cells over a %0d-cycle loop allows %0.1f %% of payload, required %0.1f %%",
           stalled, model_window, HoldLoopA, allowed, HoldRateShare * allowed);
  for (int d = 0; d < 2; d++) report_staging(d, stalled, s_tready[d]);
  measure($sformatf("stalled_%0d_a_to_b", stalled), ratio[0], "percent", HoldRateShare * allowed, 0);
  measure($sformatf("stalled_%0d_b_to_a", stalled), ratio[1], "percent", HoldRateShare * allowed, 0);

  // Packets never taken by the sources are dropped before the drain
  for (int i = 0; i < 2; i++) withdraw_pending(i);
  for (int i = 0; i < 2; i++) env.sink[i].all_ready();
  finish_test();
endtask
