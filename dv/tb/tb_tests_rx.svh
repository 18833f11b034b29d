// =============================================================================
// tb_tests_rx.svh : receive drops, reinitialization and active exit tests
// =============================================================================

// =============================================================================
// Flits held in the lane model
// =============================================================================

// A flit of A to B written into the delay line, and its count at the monitor
typedef struct {
  int unsigned  ptr;
  longint       cycle;
  longint       index;
  mc_link_hdr_t hdr;
} tb_line_flit_t;

localparam int unsigned LineDepth = 512;

function automatic int unsigned line_last_ptr(int unsigned dir);
  return (env.lane[dir].wr_ptr + LineDepth - 1) % LineDepth;
endfunction

// The flit edits below address the line at x8, where one column is one flit
function automatic void require_x8(int unsigned dir);
  if (env.monitor[dir].used_lanes != Lanes)
    tb_fail($sformatf("dir %0d runs at x%0d, the flit edits need x8", dir,
                      env.monitor[dir].used_lanes));
endfunction

function automatic bit [FlitW-1:0] line_flit(int unsigned dir, int unsigned ptr);
  bit [FlitW-1:0] flit;
  for (int k = 0; k < Lanes; k++)
    flit[k*LaneW+:LaneW] = env.lane[dir].line_data[env.monitor[dir].tx_lane[k]][ptr];
  return flit;
endfunction

function automatic void line_replace(int unsigned dir, int unsigned ptr, bit [FlitW-1:0] flit);
  int unsigned age = (env.lane[dir].wr_ptr + LineDepth - ptr) % LineDepth;
  if (age + 1 >= env.lane[dir].delay)
    tb_fail($sformatf("dir %0d: flit at line slot %0d has already left the lane model", dir, ptr));
  flit[FlitW-1:CrcLo] = tb_flit_crc(flit[CrcLo-1:0]);
  for (int k = 0; k < Lanes; k++)
    env.lane[dir].line_data[env.monitor[dir].tx_lane[k]][ptr] = flit[k*LaneW+:LaneW];
endfunction

// The flit completed at the monitor in this cycle
function automatic bit take_line_flit(int unsigned dir, output tb_line_flit_t entry);
  tb_wire_monitor mon = env.monitor[dir];
  if (mon.col_role != ColFlit || mon.slot_col != 0) return 0;
  entry.ptr   = line_last_ptr(dir);
  entry.cycle = tb_cycle;
  entry.index = mon.flits;
  entry.hdr   = mon.slot_hdr;
  return 1;
endfunction

// Bytes of the open record that start the next payload
function automatic int unsigned record_carry(int unsigned dir);
  tb_wire_monitor mon = env.monitor[dir];
  return mon.rec_open ? mon.rec_len - mon.rec_data.size() : 0;
endfunction

// A failure that lets the test run on, reported again at its end
function automatic void defer_fail(string msg);
  $display("[%0d] ERROR %s", tb_cycle, msg);
  if (deferred_failure == "") deferred_failure = msg;
endfunction

// =============================================================================
// drop_burst
// =============================================================================

localparam bit [7:0]    DropSource      = 8'd10;
localparam bit [7:0]    DropTarget[2]   = '{8'd20, 8'd21};
localparam int unsigned DropBursts[2]   = '{40, 200};
localparam int unsigned DropSourceResv  = 600;
localparam int unsigned DropHeldFirst   = 100;
localparam int unsigned DropHeldChans   = 8;
localparam bit [11:0]   ReleaseIdleAddr = 12'h034;

// Moves every data record of from_chan in the flit at ptr to to_chan, with SOP
// set. A record of to_chan then meets no credit whatever its place in the
// packet, and never takes the discard path of a tail without a packet.
function automatic int unsigned redirect_records(int unsigned ptr, int unsigned carry,
                                                 bit [7:0] from_chan, bit [7:0] to_chan);
  bit [FlitW-1:0] flit = line_flit(0, ptr);
  int unsigned pos = carry;
  int unsigned moved = 0;
  while (pos + 1 < PayBytes) begin
    int unsigned at = HdrBytes + pos;
    mc_rec_hdr_t hdr = mc_rec_hdr_t'({flit[8*(at+1)+:8], flit[8*at+:8]});
    if (flit[8*at+:8] == 8'h00) break;
    pos += RecHdrBytes;
    if (rec_is_release(hdr)) continue;
    if (hdr.chan == from_chan) begin
      hdr.chan = to_chan;
      hdr.sop  = 1'b1;
      {flit[8*(at+1)+:8], flit[8*at+:8]} = 16'(hdr);
      moved++;
    end
    pos += hdr.len_m1 + 1;
  end
  if (moved > 0) line_replace(0, ptr, flit);
  return moved;
endfunction

// One packet of DropSource whose records all reach B on to_chan
task automatic run_drop_burst(bit [7:0] to_chan, int unsigned records, output int unsigned moved);
  tb_wire_monitor mon = env.monitor[0];
  tb_packet victim = tb_packet::make(DropSource, 1'b0, records * CellBytes);
  int unsigned carry_of[int];
  int unsigned carry;
  longint unsigned data_seen, replays_seen;
  longint start = tb_cycle;
  longint done_cycle = -1;
  tb_line_flit_t entry;

  victim.optional = 1;
  env.source[0].push(victim);
  moved = 0;
  carry = record_carry(0);
  data_seen = mon.data_flits;
  replays_seen = mon.replayed_flits;

  // Replays of the burst are edited as well, and counted once
  while (done_cycle < 0 || tb_cycle - done_cycle < 600) begin
    cycles(1);
    if (tb_cycle - start > 40000)
      tb_fail($sformatf("%0d of %0d records of chan %0d redirected after 40000 cycles", moved,
                        records, DropSource));
    top_up(1, 32, 0, 32, 64, 1024, 10);
    if (take_line_flit(0, entry) && entry.hdr.ftype[FtDataBit]) begin
      require_x8(0);
      if (mon.data_flits != data_seen) begin
        carry_of[int'(entry.hdr.seq)] = carry;
        moved += redirect_records(entry.ptr, carry, DropSource, to_chan);
      end else if (mon.replayed_flits != replays_seen && carry_of.exists(int'(entry.hdr.seq))) begin
        void'(redirect_records(entry.ptr, carry_of[int'(entry.hdr.seq)], DropSource, to_chan));
      end
    end
    data_seen = mon.data_flits;
    replays_seen = mon.replayed_flits;
    carry = record_carry(0);
    if (done_cycle < 0 && moved >= records) done_cycle = tb_cycle;
  end
  $display("[%0d] %0d records of chan %0d sent to B as chan %0d in %0d cycles, %0d replayed flits",
           tb_cycle, moved, DropSource, to_chan, done_cycle - start, mon.replayed_flits);
  if (moved != records)
    tb_fail($sformatf("%0d records redirected, the packet has %0d", moved, records));
endtask

// Drop count, first logged error and its channel at B
task automatic check_drops(bit [7:0] chan, longint unsigned dropped);
  bit [31:0] count, err_log, info, status;
  longint unsigned total;
  read_count(1, EvRecDrop, count);
  apb_read(1, RegErrLog, err_log);
  apb_read(1, RegErrInfo, info);
  apb_read(1, RegIntStatus, status);
  logged_errors(1, total);
  $display("B rec_drop %0d of %0d, ERR_LOG %h ERR_INFO %h INT_STATUS %h, %0d logged errors",
           count, dropped, err_log, info, status, total);
  if (count != dropped)
    defer_fail($sformatf("B rec_drop count %0d, expected %0d", count, dropped));
  if (!err_log[31] || err_log[26:24] != 3'(IntRecDrop))
    defer_fail($sformatf("B ERR_LOG %h, expected kind %0d first", err_log, IntRecDrop));
  if (longint'(err_log[15:0]) != total - 1)
    defer_fail($sformatf("B ERR_LOG MORE %0d with %0d logged errors counted", err_log[15:0], total));
  if (!info[8] || info[7:0] != chan)
    defer_fail($sformatf("B ERR_INFO %h, expected channel %0d", info, chan));
  if (!status[IntRecDrop]) defer_fail($sformatf("B INT_STATUS %h without REC_DROP", status));
  check_count(0, EvRecDrop, 0, "rec_drop");
endtask

// B gives DropSource a large reservation, so that A can send a long burst on
// it that B never sees. Each target channel holds its whole window in stalled
// cells and has a cap of zero, so it never gets credit back while stalled.
task automatic test_drop_burst();
  bit [31:0] value;
  int unsigned moved;
  longint start;
  reset_both();
  cycles(2);
  apb_write(1, RegChanSel, DropSource);
  apb_write(1, RegChanResv, DropSourceResv);
  wait_link_up(200000);

  // A would hand the idle reservation back in release records and get it
  // back a round trip later, which thins out the burst
  apb_write(0, ReleaseIdleAddr, 32'hFFFF);
  cycles(600);
  model_progress();
  apb_write(1, RegChanSel, DropSource);
  apb_read(1, RegChanResv, value);
  if (value != DropSourceResv)
    tb_fail($sformatf("B CHAN_RESV of chan %0d reads %0d", DropSource, value));

  // Targets without credit
  foreach (DropTarget[t]) begin
    apb_write(1, RegChanSel, DropTarget[t]);
    apb_write(1, RegChanCap, 0);
    env.sink[1].set_mode(DropTarget[t], CR_STALLED);
    for (int k = 0; k < 4; k++)
      env.source[0].push(tb_packet::make(DropTarget[t], 1'b0, 1 + $urandom % CellBytes));
  end

  // Other channels hold cells at B across the bursts
  for (int c = DropHeldFirst; c < DropHeldFirst + DropHeldChans; c++)
    env.sink[1].set_mode(c, CR_STALLED);
  send_random(0, 64, DropHeldFirst, 4 * DropHeldChans, 1, 600, 10);
  send_random(1, 64, 0, 32, 1, 1024, 10);
  start = tb_cycle;
  while (!env.source[0].idle()) begin
    if (tb_cycle - start > 40000) tb_fail("A did not take the packets of the held channels");
    cycles(50);
  end
  cycles(1500);
  foreach (DropTarget[t])
    if (env.monitor[0].limit_abs[DropTarget[t]] != env.monitor[0].consumed_abs[DropTarget[t]])
      tb_fail($sformatf("chan %0d still has credit: limit %0d, consumed %0d", DropTarget[t],
                        env.monitor[0].limit_abs[DropTarget[t]],
                        env.monitor[0].consumed_abs[DropTarget[t]]));

  // Bursts
  foreach (DropBursts[b]) begin
    clear_error_state(1);
    run_drop_burst(DropTarget[b], DropBursts[b], moved);
    check_drops(DropTarget[b], moved);
  end

  // Other traffic and the held cells
  env.sink[1].all_ready();
  send_random(0, 200, 32, 64, 1, 1024, 20);
  send_random(1, 200, 32, 64, 1, 1024, 20);
  drain(400000);
  if (env.model.rx_packets[0][DropSource] != 0)
    tb_fail($sformatf("B delivered %0d packets on chan %0d", env.model.rx_packets[0][DropSource],
                      DropSource));
  foreach (DropTarget[t])
    if (env.model.rx_packets[0][DropTarget[t]] != 4)
      tb_fail($sformatf("B delivered %0d packets on chan %0d, expected 4",
                        env.model.rx_packets[0][DropTarget[t]], DropTarget[t]));

  // The drops are checked, and finish_test requires a zero count
  apb_write(1, count_addr(EvRecDrop), 0);
  finish_test();
endtask

// =============================================================================
// reinit_sweep and reinit_lane_loss
// =============================================================================

localparam int unsigned ReinitChans        = 256;
localparam int unsigned ReinitOpenMin      = 64;
localparam int unsigned ReinitMinLen       = 40;
localparam int unsigned ReinitMaxLen       = 256;

// The sweep closes one open packet per cycle without waiting for a cell,
// behind at most the records of the record FIFO, so sweep_busy stays high for
// at most this many cycles after a link.init
localparam int unsigned SweepBound         = CFG_A.channels + CFG_A.rx_rec_fifo_depth;

// Shared staging cells that the loader may fill. The margin covers the
// two-cell beat that tx_chan_ready is computed for.
localparam int unsigned TxSharedBudget = CFG_A.tx_cells - CFG_A.channels * CFG_A.tx_resv_cells - 32;
localparam int unsigned ReinitQuarters[4]  = '{0, 1, 2, 3};
localparam int unsigned ReinitKillDelay[4] = '{0, 4, 16, 48};

// Last packet given to each loaded channel, and the records given and sent
// since the load began
tb_packet reinit_last[2][ReinitChans];
longint   reinit_given[2][ReinitChans];
longint   reinit_base[2][ReinitChans];

function automatic int unsigned open_on_wire(int unsigned dir);
  int unsigned count = 0;
  foreach (env.monitor[dir].wire_pkt[c]) if (env.monitor[dir].wire_pkt[c] != null) count++;
  return count;
endfunction

function automatic longint load_records(int unsigned dir);
  longint total = 0;
  for (int c = 0; c < ReinitChans; c++) total += env.monitor[dir].consumed_abs[c];
  return total;
endfunction

// Shared staging cells that a channel with this many cells in staging uses
function automatic longint shared_use(longint cells);
  longint reserved = longint'(CFG_A.tx_resv_cells);
  return cells > reserved ? cells - reserved : 0;
endfunction

// A channel gets its next packet once the last one has left on the wire, and
// only while the cells given but not sent fit the shared staging space. The
// source takes one packet at a time and waits inside a packet that finds no
// staging room, and that wait would keep every later channel from filling
// its receive window.
function automatic void feed_open_packets(int unsigned inst, int unsigned min_len,
                                          int unsigned max_len);
  longint staged[ReinitChans];
  longint shared = 0;
  for (int c = 0; c < ReinitChans; c++) begin
    staged[c] = reinit_given[inst][c] - (env.monitor[inst].consumed_abs[c] - reinit_base[inst][c]);
    shared += shared_use(staged[c]);
  end
  for (int c = 0; c < ReinitChans; c++) begin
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

// Every consumer of both ends is stalled, and the load runs until packets are
// open on the wire in both directions and the receive windows are full
task automatic load_open_packets();
  longint start = tb_cycle;
  longint begin_records[2], last_records = -1;
  int unsigned flat = 0;
  int unsigned min_len = ReinitMinLen, max_len = ReinitMaxLen;
  void'($value$plusargs("reinit_min_len=%d", min_len));
  void'($value$plusargs("reinit_max_len=%d", max_len));

  for (int i = 0; i < 2; i++) begin
    begin_records[i] = load_records(i);
    for (int c = 0; c < ReinitChans; c++) begin
      env.sink[i].set_mode(c, CR_STALLED);
      reinit_last[i][c]  = null;
      reinit_given[i][c] = 0;
      reinit_base[i][c]  = env.monitor[i].consumed_abs[c];
    end
  end

  while (open_on_wire(0) < ReinitOpenMin || open_on_wire(1) < ReinitOpenMin || flat < 4) begin
    longint records = load_records(0) + load_records(1);
    if (tb_cycle - start > 40000)
      tb_fail($sformatf("open packets on the wire: %0d A to B, %0d B to A, expected %0d",
                        open_on_wire(0), open_on_wire(1), ReinitOpenMin));
    for (int i = 0; i < 2; i++) feed_open_packets(i, min_len, max_len);
    flat = records == last_records ? flat + 1 : 0;
    last_records = records;
    cycles(100);
  end
  $display("[%0d] open packets on the wire: %0d A to B, %0d B to A, records of the load held: %0d at B, %0d at A",
           tb_cycle, open_on_wire(0), open_on_wire(1), load_records(0) - begin_records[0],
           load_records(1) - begin_records[1]);
endtask

// First flit of a new epoch at B's transmit port
task automatic wait_epoch(int unsigned dir, int unsigned prior, int unsigned timeout);
  longint start = tb_cycle;
  while (env.monitor[dir].epoch <= prior) begin
    if (tb_cycle - start > timeout)
      tb_fail($sformatf("dir %0d started no epoch within %0d cycles", dir, timeout));
    cycles(1);
  end
endtask

// =============================================================================
// Sweep of B
// =============================================================================

task automatic wait_sweep_start(int unsigned timeout);
  longint start = tb_cycle;
  while (b_sweep_busy !== 1'b1) begin
    if (tb_cycle - start > timeout)
      tb_fail($sformatf("B started no sweep within %0d cycles of the reset of A", timeout));
    cycles(1);
  end
endtask

// Waits out B's sweep and checks the cycles it was busy since `base`
task automatic check_sweep_end(string when, longint unsigned base);
  longint start = tb_cycle;
  while (b_sweep_busy === 1'b1 && tb_cycle - start <= 4 * SweepBound) cycles(1);
  $display("[%0d] %s: B's sweep busy for %0d cycles, bound %0d", tb_cycle, when,
           b_sweep_cycles - base, SweepBound);
  if (b_sweep_cycles - base > SweepBound)
    tb_fail($sformatf("%s: B's sweep busy for %0d cycles with its consumers stalled, expected at most %0d",
                      when, b_sweep_cycles - base, SweepBound));
endtask

// A reset peer stays quiet for 1,024 cycles, longer than the sweep, so the
// initialization owed for the second reset comes after the sweep and is
// never held
task automatic check_no_hold(string when, longint unsigned base);
  if (b_hold_cycles != base)
    tb_fail($sformatf("%s: B held an initialization for %0d cycles after its sweep of at most %0d cycles",
                      when, b_hold_cycles - base, SweepBound));
endtask

// The second reset must land while the sweep still closes the packets left
// open by the first one
task automatic check_reset_in_sweep(string when, int unsigned open, longint sweep_start);
  if (b_sweep_busy !== 1'b1)
    tb_fail($sformatf("%s: B's sweep ended within %0d cycles, before the second reset of A, with %0d packets open on the wire",
                      when, tb_cycle - sweep_start, open));
endtask

// B keeps its consumers stalled across two resets of A. The second reset
// lands inside the sweep of B's first initialization, a quarter step of the
// open packets further in each round.
task automatic test_reinit_sweep();
  tb_apb_req first_apb, second_apb;
  tb_packet first_packet, second_packet;
  bring_up();
  foreach (ReinitQuarters[r]) begin
    string when = $sformatf("round %0d", r);
    int unsigned open, delay;
    int unsigned prior;
    longint sweep_start, second_reset;
    longint unsigned hold_before, sweep_before, second_before;

    load_open_packets();
    open = open_on_wire(0);
    delay = open * ReinitQuarters[r] / 4 + $urandom % 4;
    prior = env.monitor[1].epoch;
    hold_before = b_hold_cycles;
    sweep_before = b_sweep_cycles;
    reset_instance(0, 20, first_apb, first_packet);
    env.sink[0].all_ready();
    wait_sweep_start(200000);
    sweep_start = tb_cycle;
    while (tb_cycle - sweep_start < delay) begin
      for (int i = 0; i < 2; i++) top_up(i, 32, 0, ReinitChans, 1, 1024, 10);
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
    $display("[%0d] %s: B's second epoch %0d cycles after the second reset of A", tb_cycle, when,
             tb_cycle - second_reset);
    check_no_hold(when, hold_before);
    cycles(4);
    check_sweep_end($sformatf("%s, second initialization", when), second_before);
    env.sink[1].all_ready();

    wait_link_up(200000);
    run_loaded(2000, 32, 0, 256, 1, 1024);

    // A packet of B that lost its head in the transmit pipeline at B's
    // initialization is skipped only when a later packet of its channel arrives
    send_every_channel();
    drain(400000);

    // The packet of the first reset may be lost with the second one
    apb_wait(first_apb);
    if (first_apb.err || first_apb.rdata != IdValue)
      tb_fail($sformatf("first APB read after the first reset returned %h err %0d",
                        first_apb.rdata, first_apb.err));
    if (first_packet.accept_cycle < 0)
      tb_fail("A did not take the packet presented in the first cycle after its first reset");
    check_first_access(second_apb, second_packet);
  end
  send_random(0, 200, 0, 256, 1, 1024, 20);
  send_random(1, 200, 0, 256, 1, 1024, 20);
  finish_test();
endtask

// A lane of one direction is lost in the exchange that follows a reset of A,
// a few cycles later in each round
task automatic test_reinit_lane_loss();
  tb_apb_req first_apb;
  tb_packet first_packet;
  int unsigned state, tx_width, rx_width;
  bring_up();
  foreach (ReinitKillDelay[r]) begin
    int unsigned dir = r % 2;
    int unsigned lane = 2 + r;
    bit killed = 0;
    load_open_packets();
    reset_instance(0, 20, first_apb, first_packet);
    for (int i = 0; i < 2; i++) env.sink[i].all_ready();
    state = StateActive;
    for (int t = 0; t < 20000 && state == StateActive; t++) read_status(1, state, tx_width, rx_width);
    if (state == StateActive) tb_fail("B never left the active state after the reset of A");
    for (int t = 0; t < 20000 && !killed; t++) begin
      read_status(1, state, tx_width, rx_width);
      if (state == StateExchange || state == StateActive) begin
        cycles(ReinitKillDelay[r]);
        env.lane[dir].kill(lane);
        killed = 1;
        $display("[%0d] round %0d: lane %0d of dir %0d killed %0d cycles after B reported state %0d",
                 tb_cycle, r, lane, dir, ReinitKillDelay[r], state);
      end
    end
    if (!killed) tb_fail("exchange never reached after the reset of A");
    wait_link_up(400000);
    run_loaded(2000, 32, 0, 256, 1, 1024);

    // As in reinit_sweep, a packet lost at the initialization is skipped only
    // when a later packet of its channel arrives
    send_every_channel();
    drain(400000);
    check_first_access(first_apb, first_packet);
    env.lane[dir].restore(lane);
  end
  send_random(0, 200, 0, 256, 1, 1024, 20);
  send_random(1, 200, 0, 256, 1, 1024, 20);
  finish_test();
endtask

// =============================================================================
// seq_loss_exit
// =============================================================================

// A data flit of A to B becomes an idle flit of the same sequence and header
// fields, so that B sees it lost without a CRC error
function automatic void lose_flit(tb_line_flit_t entry);
  bit [FlitW-1:0] flit = line_flit(0, entry.ptr);
  flit[3:0] = entry.hdr.ftype[FtNakBit] ? FT_IDLE_NAK : FT_IDLE;
  flit[CrcLo-1:HdrBytes*8] = '0;
  line_replace(0, entry.ptr, flit);
  $display("[%0d] data flit %0d of A to B, flit %0d at the monitor, lost in the lane model",
           tb_cycle, entry.hdr.seq, entry.index);
endfunction

function automatic int latest_data(ref tb_line_flit_t sent[$], input int from);
  for (int i = from; i >= 0; i--) if (sent[i].hdr.ftype[FtDataBit]) return i;
  return -1;
endfunction

function automatic void note_flit(ref tb_line_flit_t sent[$]);
  tb_line_flit_t entry;
  if (!take_line_flit(0, entry)) return;
  sent.push_back(entry);
  if (sent.size() > 256) void'(sent.pop_front());
endfunction

// Flits of A that never reached B's receive check, from earlier exits
longint exit_undelivered;

// One exit of A to B from the active state with one data flit lost just
// before it. The exit is a retrain request on A, or a loss of lane 3 once
// `after` more flits have left the lane model behind the lost one.
task automatic exit_round(bit by_lane, int unsigned after, ref int unsigned reached,
                          ref int unsigned revealed);
  tb_wire_monitor mon = env.monitor[0];
  tb_line_flit_t sent[$];
  tb_line_flit_t lost;
  tb_apb_req req;
  longint prior = mon.activations;
  longint start, kill_cycle;
  longint last_delivered;
  int target;
  int position;
  bit [31:0] received, seq_err, err_log, info;
  longint unsigned total;
  string outcome;

  require_x8(0);
  clear_error_state(1);
  run_loaded(400, 64, 0, 32, 256, 1024);

  if (!by_lane) begin
    req = env.apb[0].post(1, RegCtrl, 32'h3);
    start = tb_cycle;
    while (mon.col_role != ColTrain) begin
      if (tb_cycle - start > 2000) tb_fail("A sent no training after the retrain request");
      top_up(0, 64, 0, 32, 256, 1024, 10);
      cycles(1);
      note_flit(sent);
    end
    target = latest_data(sent, sent.size() - 1 - after);
    if (target < 0) tb_fail("no data flit among the last flits before the retrain");
    lost = sent[target];
    lose_flit(lost);
  end else begin
    while (sent.size() < 32) begin
      top_up(0, 64, 0, 32, 256, 1024, 10);
      cycles(1);
      note_flit(sent);
    end
    target = latest_data(sent, sent.size() - 1 - after - 8);
    if (target < 0) tb_fail("no data flit in the last 32 flits");
    lost = sent[target];
    lose_flit(lost);
    kill_cycle = sent[target+after].cycle + longint'(env.lane[0].delay) - 1;
    while (tb_cycle < kill_cycle) cycles(1);
    env.lane[0].kill(3);
    $display("[%0d] lane 3 of A to B killed, %0d flits behind the lost one delivered", tb_cycle,
             after);
  end

  // Counts at B while A to B is down, before the resume can reach B
  start = tb_cycle;
  while (mon.active) begin
    if (tb_cycle - start > 2000) tb_fail("A to B did not leave the active state");
    cycles(1);
  end
  cycles(env.lane[0].delay + 16);
  read_count(1, EvFlitRx, received);
  read_count(1, EvSeqErr, seq_err);
  apb_read(1, RegErrLog, err_log);
  apb_read(1, RegErrInfo, info);
  logged_errors(1, total);
  if (mon.activations != prior) tb_fail("A to B resumed before B's counters were read");

  // Flits that reached B's receive check form a prefix of those sent
  last_delivered = longint'(received) + exit_undelivered;
  exit_undelivered = mon.flits - longint'(received);
  position = int'(last_delivered - (lost.index + 1));
  outcome = "not revealed";
  if (position >= 0) outcome = $sformatf("revealed by flit %0d from the last", position);
  $display("[%0d] %s exit: flit %0d of %0d sent reached B last, lost flit %0d %s, seq_err %0d, ERR_LOG %h ERR_INFO %h",
           tb_cycle, by_lane ? "lane loss" : "retrain", last_delivered, mon.flits, lost.index,
           outcome, seq_err, err_log, info);
  if (last_delivered > mon.flits || last_delivered < lost.index - 64)
    tb_fail($sformatf("B received %0d flits, which does not fit %0d sent", received, mon.flits));
  if (position >= 0) begin
    revealed++;
    if (position <= 1) reached++;
    if (seq_err == 0)
      defer_fail($sformatf("flit %0d lost before the exit and revealed by flit %0d from the last, B seq_err 0, expected at least 1",
                           lost.hdr.seq, position));
    if (total == seq_err) check_err_log(1, 1, IntSeqErr, lost.hdr.seq);
  end

  // Back at x8
  wait_relink(0, prior, 200000);
  if (by_lane) begin
    env.lane[0].restore(3);
    retrain_and_count();
  end
  run_loaded(1000, 64, 0, 32, 256, 1024);
endtask

// A retrain without a loss, which also sets the count of flits of A that
// never reached B's receive check
task automatic retrain_and_count();
  tb_wire_monitor mon = env.monitor[0];
  longint prior = mon.activations;
  longint start = tb_cycle;
  bit [31:0] received;
  tb_apb_req req = env.apb[0].post(1, RegCtrl, 32'h3);
  while (mon.active) begin
    if (tb_cycle - start > 2000) tb_fail("A to B did not leave the active state");
    cycles(1);
  end
  cycles(env.lane[0].delay + 16);
  read_count(1, EvFlitRx, received);
  if (mon.activations != prior) tb_fail("A to B resumed before B's counters were read");
  exit_undelivered = mon.flits - longint'(received);
  $display("[%0d] retrain: %0d flits of A to B never reached B's receive check", tb_cycle,
           exit_undelivered);
  wait_relink(0, prior, 200000);
endtask

task automatic test_seq_loss_exit();
  int unsigned reached = 0, revealed = 0;
  bring_up();
  run_loaded(1000, 64, 0, 32, 256, 1024);
  retrain_and_count();
  run_loaded(1000, 64, 0, 32, 256, 1024);
  for (int after = 4; after >= 1; after--) exit_round(0, after, reached, revealed);
  for (int after = 6; after >= 1; after--) exit_round(1, after, reached, revealed);
  $display("%0d losses revealed before the exit, %0d of them only by one of the last two flits",
           revealed, reached);
  if (reached == 0) tb_fail("no loss was revealed only by one of the last two flits at B");
  drain(400000);
  finish_test();
endtask
