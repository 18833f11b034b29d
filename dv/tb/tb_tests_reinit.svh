// =============================================================================
// tb_tests_reinit.svh : second initialization behind stalled consumers
// =============================================================================

// =============================================================================
// reinit_stalled_release
// =============================================================================

// Channels below FlowChans have a cap of zero at B and ready consumers, so
// their window at B is the reservation and never changes
localparam int unsigned FlowChans        = 8;
localparam int unsigned HeldFirst        = FlowChans;
localparam int unsigned HeldChans        = ReinitChans - FlowChans;
localparam int unsigned ResvReset        = 4;
localparam int unsigned FastReleaseIdle  = 16;
localparam int unsigned FlowMaxLen       = 128;
localparam int unsigned StalledRounds    = 3;
localparam int unsigned FlatPolls        = 4;
localparam int unsigned CalendarWait     = 3000;
localparam int unsigned StuckCycles      = 20000;

// Limit watch
bit          first_limit_seen[2][ReinitChans];
int unsigned first_limit_epoch[2];
int unsigned first_limit_count[2];
int unsigned flow_fault_epoch[FlowChans];
longint      first_drop_cycle = -1;

// A side's limits ride its own flits, so they restart with its epoch
function automatic void check_first_limits(int unsigned side);
  tb_wire_monitor carrier = env.monitor[side];
  tb_wire_monitor holder = env.monitor[1-side];
  if (carrier.epoch != first_limit_epoch[side]) begin
    first_limit_epoch[side] = carrier.epoch;
    first_limit_count[side] = 0;
    foreach (first_limit_seen[side][c]) first_limit_seen[side][c] = 0;
  end
  for (int c = 0; c < ReinitChans; c++) begin
    if (first_limit_seen[side][c] || holder.limit_abs[c] == 0) continue;
    first_limit_seen[side][c] = 1;
    first_limit_count[side]++;
    if (holder.limit_abs[c] != ResvReset)
      defer_fail($sformatf("inst %0d epoch %0d chan %0d: first limit after reset %0d, expected %0d",
                           side, carrier.epoch, c, holder.limit_abs[c], ResvReset));
  end
endfunction

// B's limit of a flow channel is its window plus the cells freed and the
// credit released, so it never passes the window plus the records A sent.
// Both directions must have started the epoch of the last reset of A.
function automatic void check_flow_limits();
  tb_wire_monitor mon = env.monitor[0];
  if (mon.expect_init || env.monitor[1].expect_init) return;
  for (int c = 0; c < FlowChans; c++) begin
    if (mon.limit_abs[c] <= ResvReset + mon.consumed_abs[c]) continue;
    if (flow_fault_epoch[c] == env.monitor[1].epoch) continue;
    flow_fault_epoch[c] = env.monitor[1].epoch;
    defer_fail($sformatf("B epoch %0d chan %0d: B advertises limit %0d with %0d credits sent by A, window %0d",
                         env.monitor[1].epoch, c, mon.limit_abs[c], mon.consumed_abs[c], ResvReset));
  end
endfunction

// Every epoch of A follows a reset of A, and only the first one of B does
task automatic watch_stalled_limits();
  forever begin
    cycles(1);
    check_first_limits(0);
    if (env.monitor[1].epoch == 1) check_first_limits(1);
    check_flow_limits();
  end
endtask

// =============================================================================
// Loading
// =============================================================================

function automatic void init_feed(int unsigned inst);
  for (int c = 0; c < ReinitChans; c++) begin
    reinit_last[inst][c]  = null;
    reinit_given[inst][c] = 0;
    reinit_base[inst][c]  = env.monitor[inst].consumed_abs[c];
  end
endfunction

// feed_open_packets for a range of channels, with the staging of all of them
function automatic void feed_range(int unsigned inst, int unsigned first, int unsigned count,
                                   int unsigned min_len, int unsigned max_len);
  longint staged[ReinitChans];
  longint shared = 0;
  for (int c = 0; c < ReinitChans; c++) begin
    staged[c] = reinit_given[inst][c] - (env.monitor[inst].consumed_abs[c] - reinit_base[inst][c]);
    shared += shared_use(staged[c]);
  end
  for (int c = first; c < first + count; c++) begin
    tb_packet last = reinit_last[inst][c];
    if (last == null || last.eop_cycle >= 0) begin
      int unsigned len = min_len + ($urandom % (max_len - min_len + 1));
      tb_packet p = tb_packet::make(8'(c), ($urandom % 100) < 10, len);
      longint growth = shared_use(staged[c] + p.records()) - shared_use(staged[c]);
      if (shared + growth > TxSharedBudget) continue;
      shared += growth;
      env.source[inst].push(p);
      reinit_last[inst][c] = p;
      reinit_given[inst][c] += p.records();
    end
  end
endfunction

function automatic longint range_records(int unsigned first, int unsigned count);
  longint total = 0;
  for (int c = first; c < first + count; c++) total += env.monitor[0].consumed_abs[c];
  return total;
endfunction

// Packets of A not yet taken by the source are dropped before a reset, so
// that the short epoch after it carries release records only
function automatic void withdraw_pending(int unsigned inst);
  foreach (env.source[inst].pending[c]) begin
    env.source[inst].pending_count -= env.source[inst].pending[c].size();
    env.source[inst].pending[c].delete();
  end
endfunction

// A returns idle credit 16 cycles after a channel empties, down to zero
task automatic set_fast_release();
  apb_write(0, ReleaseIdleAddr, FastReleaseIdle);
  apb_write(0, ReleaseFloorAddr, 0);
endtask

// Held channels fill their windows at B while the flow channels keep moving
task automatic load_held_channels();
  longint start = tb_cycle;
  longint last_records = -1;
  int unsigned flat = 0;
  init_feed(0);
  for (int c = HeldFirst; c < HeldFirst + HeldChans; c++) env.sink[1].set_mode(c, CR_STALLED);
  while (open_on_wire(0) < ReinitOpenMin || flat < FlatPolls) begin
    longint records = range_records(HeldFirst, HeldChans);
    if (tb_cycle - start > 40000)
      tb_fail($sformatf("held channels: %0d packets open on the wire after 40000 cycles, expected %0d",
                        open_on_wire(0), ReinitOpenMin));
    feed_range(0, HeldFirst, HeldChans, ReinitMinLen, ReinitMaxLen);
    feed_range(0, 0, FlowChans, 1, FlowMaxLen);
    top_up(1, 32, 0, ReinitChans, 1, 1024, 10);
    flat = records == last_records ? flat + 1 : 0;
    last_records = records;
    cycles(100);
  end
  $display("[%0d] held channels loaded: %0d packets open on the wire A to B, %0d records of held channels",
           tb_cycle, open_on_wire(0), range_records(HeldFirst, HeldChans));
endtask

// Flow channels get a packet now and then, so that they go idle and release
task automatic run_sparse_flow(int unsigned n);
  repeat (n) begin
    for (int c = 0; c < FlowChans; c++) begin
      tb_packet last = reinit_last[0][c];
      if ((last == null || last.eop_cycle >= 0) && ($urandom % 100) < 2) begin
        tb_packet p = tb_packet::make(8'(c), 1'b0, 1 + $urandom % FlowMaxLen);
        env.source[0].push(p);
        reinit_last[0][c] = p;
      end
    end
    top_up(1, 32, 0, ReinitChans, 1, 1024, 10);
    cycles(1);
  end
endtask

// Every consumer of B is stalled and A sends on every channel until no
// record moves, so every channel with a packet waiting uses all its credit
task automatic fill_all_channels(int unsigned round);
  tb_wire_monitor mon = env.monitor[0];
  longint start = tb_cycle;
  longint last_records = -1;
  int unsigned flat = 0;
  int unsigned full = 0;
  init_feed(0);
  for (int c = 0; c < ReinitChans; c++) env.sink[1].set_mode(c, CR_STALLED);
  while (flat < FlatPolls) begin
    longint records = load_records(0);
    if (tb_cycle - start > 40000) tb_fail("records of A to B still moving after 40000 cycles");
    feed_range(0, HeldFirst, HeldChans, ReinitMinLen, ReinitMaxLen);
    feed_range(0, 0, FlowChans, 1, FlowMaxLen);
    top_up(1, 32, 0, ReinitChans, 1, 1024, 10);
    flat = records == last_records ? flat + 1 : 0;
    last_records = records;
    cycles(100);
    check_no_drop($sformatf("round %0d, credit used on every channel", round));
  end
  for (int c = 0; c < ReinitChans; c++) if (mon.consumed_abs[c] == mon.limit_abs[c]) full++;
  $display("[%0d] round %0d: %0d records sent, %0d of %0d channels at their full credit",
           tb_cycle, round, load_records(0), full, ReinitChans);
  for (int c = 0; c < FlowChans; c++) begin
    $display("round %0d flow chan %0d: limit %0d, sent %0d", round, c, mon.limit_abs[c],
             mon.consumed_abs[c]);
    if (mon.consumed_abs[c] != mon.limit_abs[c])
      defer_fail($sformatf("round %0d chan %0d: A sent %0d records against a limit of %0d", round,
                           c, mon.consumed_abs[c], mon.limit_abs[c]));
  end
  if (first_limit_count[0] != ReinitChans)
    defer_fail($sformatf("round %0d: A's first limit seen on %0d of %0d channels", round,
                         first_limit_count[0], ReinitChans));
endtask

// No record of A may be dropped by B's credit check. The first drop is
// reported with the channel that ERR_INFO holds.
task automatic check_no_drop(string when);
  bit [31:0] count, err_log, info;
  read_count(1, EvRecDrop, count);
  if (count == 0 || first_drop_cycle >= 0) return;
  first_drop_cycle = tb_cycle;
  apb_read(1, RegErrLog, err_log);
  apb_read(1, RegErrInfo, info);
  defer_fail($sformatf("%s: B rec_drop %0d, expected 0 (ERR_LOG %h, ERR_INFO %h)", when, count,
                       err_log, info));
endtask

// A packet that lost its head in the transmit pipeline at an initialization
// is skipped only when a later packet of its channel arrives
function automatic void send_every_channel();
  for (int i = 0; i < 2; i++)
    for (int c = 0; c < ReinitChans; c++)
      env.source[i].push(tb_packet::make(8'(c), 1'b0, 1 + $urandom % 64));
endfunction

// Loaded traffic on every channel with the drop count read every 100 cycles
task automatic run_loaded_watched(int unsigned n, string when);
  for (int t = 0; t < n; t += 100) begin
    for (int i = 0; i < 2; i++) top_up(i, 32, 0, ReinitChans, 1, 1024, 10);
    cycles(100);
    check_no_drop(when);
  end
endtask

// drain, which names the packets still owed when nothing has moved for a
// while, before the watchdog ends the run
task automatic drain_reported(string when);
  longint start = tb_cycle;
  model_progress();
  while (env.busy()) begin
    if (tb_cycle - env.model.last_progress > StuckCycles || tb_cycle - start > 400000) begin
      int unsigned shown = 0;
      env.model.report();
      report_wires();
      for (int d = 0; d < 2; d++) begin
        $display("dir %0d: source pending %0d, current %s", d, env.source[d].pending_count,
                 env.source[d].current == null ? "none" : env.source[d].current.describe());
        for (int c = 0; c < ReinitChans; c++)
          foreach (env.model.expected[d][c][k]) begin
            tb_packet p = env.model.expected[d][c][k];
            if (p.optional || shown >= 16) continue;
            shown++;
            $display("owed %s sop_sent %0d eop_cycle %0d, limit %0d sent %0d, tx_chan_ready %0d",
                     p.describe(), p.sop_sent, p.eop_cycle, env.monitor[d].limit_abs[c],
                     env.monitor[d].consumed_abs[c], tx_chan_ready[d][c]);
          end
      end
      tb_fail($sformatf("%s: traffic stuck for %0d cycles", when, tb_cycle - env.model.last_progress));
    end
    cycles(64);
    check_no_drop(when);
  end
endtask

// After the drain, a window is the limit less the records sent. It is the
// reservation on the flow channels and never below it on the others, and the
// windows of one side fit its 2,048 cells.
function automatic void check_windows(int unsigned side);
  tb_wire_monitor holder = env.monitor[1-side];
  longint total = 0;
  for (int c = 0; c < ReinitChans; c++) begin
    longint window = holder.limit_abs[c] - holder.consumed_abs[c];
    total += window;
    if (window < ResvReset || (side == 1 && c < FlowChans && window != ResvReset))
      defer_fail($sformatf("inst %0d chan %0d: window %0d after the drain (limit %0d, sent %0d)",
                           side, c, window, holder.limit_abs[c], holder.consumed_abs[c]));
  end
  $display("inst %0d: windows after the drain sum to %0d cells", side, total);
  if (total > CFG_A.rx_cells)
    defer_fail($sformatf("inst %0d: windows sum to %0d cells, more than %0d", side, total,
                         CFG_A.rx_cells));
endfunction

// =============================================================================
// Rounds
// =============================================================================

task automatic stalled_round(int unsigned round);
  tb_apb_req first_apb, second_apb;
  tb_packet first_packet, second_packet;
  string when = $sformatf("round %0d", round);
  int unsigned open, delay;
  int unsigned prior;
  longint sweep_start, second_reset;
  longint unsigned hold_before, sweep_before, second_before, releases_before, records_before;

  load_held_channels();

  // Flow channels free cells and A releases credit across both resets
  set_fast_release();
  run_sparse_flow(200 + $urandom % 200);
  withdraw_pending(0);
  open = open_on_wire(0);
  delay = round * open / 4 + $urandom % (open / 4);
  prior = env.monitor[1].epoch;
  hold_before = b_hold_cycles;
  sweep_before = b_sweep_cycles;
  reset_instance(0, 20, first_apb, first_packet);
  set_fast_release();
  wait_sweep_start(200000);
  sweep_start = tb_cycle;
  releases_before = env.monitor[0].releases;
  records_before = env.monitor[0].records;
  while (tb_cycle - sweep_start < delay) begin
    top_up(1, 32, 0, ReinitChans, 1, 1024, 10);
    cycles(1);
  end
  check_reset_in_sweep(when, open, sweep_start);
  $display("[%0d] %s: second reset of A %0d cycles into B's sweep, %0d packets open on the wire A to B",
           tb_cycle, when, tb_cycle - sweep_start, open);

  // Second reset, owed after the sweep
  second_reset = tb_cycle;
  reset_instance(0, 20, second_apb, second_packet);
  check_sweep_end($sformatf("%s, first initialization", when), sweep_before);
  second_before = b_sweep_cycles;
  wait_epoch(1, prior + 1, 200000);
  $display("[%0d] %s: B's second epoch %0d cycles after the second reset of A, A sent %0d releases and %0d data records between the resets",
           tb_cycle, when, tb_cycle - second_reset, env.monitor[0].releases - releases_before,
           env.monitor[0].records - records_before);
  check_no_hold(when, hold_before);
  cycles(4);
  check_sweep_end($sformatf("%s, second initialization", when), second_before);

  // Retrain, then every channel up to its credit
  env.sink[1].all_ready();
  wait_link_up(200000);
  check_no_drop($sformatf("round %0d, link up", round));
  apb_write(1, RegErrLog, 0);
  fill_all_channels(round);
  env.sink[1].all_ready();
  run_loaded_watched(2000, $sformatf("round %0d, loaded", round));
  send_every_channel();
  drain_reported($sformatf("round %0d", round));

  apb_wait(first_apb);
  if (first_apb.err || first_apb.rdata != IdValue)
    tb_fail($sformatf("first APB read after the first reset returned %h err %0d", first_apb.rdata,
                      first_apb.err));
  if (first_packet.accept_cycle < 0)
    tb_fail("A did not take the packet presented in the first cycle after its first reset");
  check_first_access(second_apb, second_packet);
endtask

// B keeps the consumers of channels 8 to 255 stalled across a reset of A
// while channels 0 to 7 keep freeing cells and A releases idle credit, and A
// is reset again during B's sweep
task automatic test_reinit_stalled_release();
  fork
    watch_stalled_limits();
  join_none
  reset_both();
  cycles(2);
  for (int c = 0; c < FlowChans; c++) begin
    apb_write(1, RegChanSel, c);
    apb_write(1, RegChanCap, 0);
  end
  wait_link_up(200000);
  cycles(600);
  model_progress();

  for (int r = 0; r < StalledRounds; r++) stalled_round(r);
  send_random(0, 200, 0, ReinitChans, 1, 1024, 20);
  send_random(1, 200, 0, ReinitChans, 1, 1024, 20);
  send_every_channel();
  drain_reported("last traffic");
  cycles(CalendarWait);
  for (int i = 0; i < 2; i++) check_windows(i);
  check_paired_since_reset("last traffic");
  finish_test();
endtask
