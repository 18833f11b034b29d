// =============================================================================
// tb_tests_link.svh : bit errors, degrade, retrain and replay tests
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

function automatic void report_figure(string name, real value, string unit);
  $display("MEASURE %s %0.1f %s target none", name, value, unit);
endfunction

// Keeps at least level packets waiting at a source
function automatic void top_up(int unsigned inst, int unsigned level, int unsigned first_chan,
                               int unsigned chans, int unsigned min_len, int unsigned max_len,
                               int unsigned latency_pct);
  while (env.source[inst].pending_count < level)
    send_random(inst, 1, first_chan, chans, min_len, max_len, latency_pct);
endfunction

// Runs n cycles while both sources stay loaded
task automatic run_loaded(int unsigned n, int unsigned level, int unsigned first_chan,
                          int unsigned chans, int unsigned min_len, int unsigned max_len);
  for (int t = 0; t < n; t += 50) begin
    for (int i = 0; i < 2; i++) top_up(i, level, first_chan, chans, min_len, max_len, 10);
    cycles(50);
  end
endtask

// The direction stops and starts again after a retrain
task automatic wait_relink(int unsigned dir, longint prior, int unsigned timeout);
  longint start = tb_cycle;
  while (env.monitor[dir].activations <= prior) begin
    if (tb_cycle - start > timeout)
      tb_fail($sformatf("dir %0d did not retrain within %0d cycles", dir, timeout));
    cycles(8);
  end
  wait_link_up(timeout);
endtask

task automatic check_widths(int unsigned inst, int unsigned tx_expected, int unsigned rx_expected);
  int unsigned state, tx_width, rx_width;
  read_status(inst, state, tx_width, rx_width);
  $display("inst %0d STATE %0d TX_WIDTH %0d RX_WIDTH %0d", inst, state, tx_width, rx_width);
  if (state != StateActive || tx_width != tx_expected || rx_width != rx_expected)
    tb_fail($sformatf("inst %0d STATE %0d TX_WIDTH %0d RX_WIDTH %0d, expected %0d, %0d and %0d",
                      inst, state, tx_width, rx_width, StateActive, tx_expected, rx_expected));
endtask

// Lane sets of direction dir (A to B for 0) in STATUS: the sender's TX_LANES
// holds the transmit lanes the receiver identified, and the receiver's
// RX_LANES the receive lanes it found healthy, not only those in use
task automatic check_lane_sets(int unsigned dir);
  bit [31:0] status;
  bit [7:0] healthy = '0, used = '0, healthy_rx = '0, used_rx = '0;
  tb_lane_model lanes = env.lane[dir];
  for (int n = 0; n < Lanes; n++) begin
    if (!lanes.killed[n]) begin
      healthy[n] = 1;
      healthy_rx[lanes.lane_map[n]] = 1;
    end
    if (env.monitor[dir].lane_used[n]) begin
      used[n] = 1;
      used_rx[lanes.lane_map[n]] = 1;
    end
  end
  apb_read(dir, RegStatus, status);
  $display("dir %0d: TX_LANES %h (healthy %h, used %h)", dir, status[15:8], healthy, used);
  if (status[15:8] != healthy)
    tb_fail($sformatf("dir %0d: TX_LANES %h, expected %h", dir, status[15:8], healthy));
  apb_read(1 - dir, RegStatus, status);
  $display("dir %0d: RX_LANES %h (healthy %h, used %h)", dir, status[23:16], healthy_rx, used_rx);
  if (status[23:16] != healthy_rx)
    tb_fail($sformatf("dir %0d: RX_LANES %h, expected %h", dir, status[23:16], healthy_rx));
endtask

// =============================================================================
// Bit errors
// =============================================================================

// Header bits of idle and data flits both ways; every hit is one crc_err
task automatic test_header_errors();
  int unsigned idle_hits = 8, data_hits = 8;
  bring_up();
  for (int d = 0; d < 2; d++) env.lane[d].target_word = 0;

  // Idle link, type bits first
  for (int k = 0; k < idle_hits; k++) begin
    for (int d = 0; d < 2; d++) begin
      env.lane[d].target_bit = k < 4 ? k : 4 + $urandom % 60;
      env.lane[d].corrupt_idle_count = 1;
    end
    cycles(400);
  end

  // Loaded link, data flits on their first transmission
  for (int k = 0; k < data_hits; k++) begin
    for (int d = 0; d < 2; d++) begin
      env.lane[d].target_bit = k < 4 ? k : 4 + $urandom % 60;
      env.lane[d].corrupt_seq = int'(SeqW'(env.monitor[d].next_seq + 6));
    end
    run_loaded(600, 40, 0, 16, 1, 600);
  end
  cycles(500);
  for (int d = 0; d < 2; d++) begin
    foreach (env.lane[d].corrupt_hdrs[i])
      $display("dir %0d hit %0d: type %h seq %0d", d, i, env.lane[d].corrupt_hdrs[i].ftype,
               env.lane[d].corrupt_hdrs[i].seq);
    if (env.lane[d].corrupt_done != idle_hits + data_hits)
      tb_fail($sformatf("dir %0d: %0d of %0d header hits applied", d, env.lane[d].corrupt_done,
                        idle_hits + data_hits));
    if (env.monitor[d].activations != 1) tb_fail($sformatf("dir %0d retrained", d));
  end
  for (int i = 0; i < 2; i++) begin
    check_count(i, EvCrcErr, idle_hits + data_hits, "crc_err");
    check_count(i, EvRetrain, 0, "retrain");
    check_count_min(i, EvReplay, data_hits, "replay");
  end
  finish_test();
endtask

// A data flit whose type reads FT_TRAIN, and one whose first word is a whole
// valid training word, are bad flits and never start a retrain
task automatic test_train_type();
  int unsigned hits = 4;
  bring_up();
  for (int k = 0; k < 2 * hits; k++) begin
    if (k < hits) env.lane[0].train_type_count = 1;
    else env.lane[0].train_word_count = 1;
    if (k < hits) env.lane[1].train_type_count = 1;
    else env.lane[1].train_word_count = 1;
    run_loaded(600, 40, 0, 16, 1, 600);
  end
  cycles(500);
  for (int d = 0; d < 2; d++) begin
    if (env.lane[d].corrupt_done != 2 * hits)
      tb_fail($sformatf("dir %0d: %0d of %0d flits hit", d, env.lane[d].corrupt_done, 2 * hits));
    if (env.monitor[d].activations != 1) tb_fail($sformatf("dir %0d retrained", d));
  end
  for (int i = 0; i < 2; i++) begin
    check_count(i, EvCrcErr, 2 * hits, "crc_err");
    check_count(i, EvRetrain, 0, "retrain");
  end
  finish_test();
endtask

// One bad marker counts once. Two in a row on one lane reach a limit of 2
// and force a retrain, with no packet lost.
task automatic test_marker_errors();
  longint prior;
  bring_up();
  apb_write(1, RegMarkerLimit, 2);

  env.lane[0].corrupt_marker_count = 1;
  while (env.lane[0].marker_hits < 1) run_loaded(500, 20, 0, 16, 1, 600);
  run_loaded(500, 20, 0, 16, 1, 600);
  check_count(1, EvMarkerErr, 1, "marker_err");
  check_count(1, EvRetrain, 0, "retrain");
  if (env.monitor[0].activations != 1) tb_fail("one bad marker forced a retrain");

  // Next two markers, same logical lane
  prior = env.monitor[0].activations;
  env.lane[0].marker_lane = 3;
  env.lane[0].corrupt_marker_count = 2;
  while (env.lane[0].marker_hits < 3) run_loaded(500, 20, 0, 16, 1, 600);
  wait_relink(0, prior, 20000);
  check_count(1, EvMarkerErr, 3, "marker_err");
  check_count_min(1, EvRetrain, 1, "retrain");
  $display("markers seen: dir 0 %0d, dir 1 %0d", env.monitor[0].markers, env.monitor[1].markers);
  finish_test();
endtask

// Single-bit errors at a random rate on every lane and bit of every flit
task automatic test_random_errors();
  bit [31:0] crc_errors;
  for (int d = 0; d < 2; d++) begin
    env.lane[d].randomize_skew(16);
    env.lane[d].gap_pct = 1;
  end
  env.lane[0].reverse_lanes();
  bring_up();
  for (int d = 0; d < 2; d++) env.lane[d].error_interval = 1500;
  for (int i = 0; i < 2; i++) env.sink[i].ready_pct = 80;
  run_loaded(30000, 40, 0, 64, 1, 1024);
  for (int d = 0; d < 2; d++) env.lane[d].error_interval = 0;
  cycles(2000);
  for (int d = 0; d < 2; d++) begin
    read_count(1 - d, EvCrcErr, crc_errors);
    $display("dir %0d: %0d random bit errors, %0d crc_err, %0d flits replayed", d,
             env.lane[d].random_errors, crc_errors, env.monitor[d].replayed_flits);
    if (env.lane[d].random_errors < 10) tb_fail($sformatf("dir %0d: too few errors", d));
    // Two errors in one flit count once
    if (crc_errors > env.lane[d].random_errors || crc_errors + 2 < env.lane[d].random_errors)
      tb_fail($sformatf("dir %0d: %0d crc_err for %0d bit errors", d, crc_errors,
                        env.lane[d].random_errors));
  end
  for (int i = 0; i < 2; i++) check_count(i, EvRetrain, 0, "retrain");
  finish_test();
endtask

// =============================================================================
// Degrade
// =============================================================================

// Lane 2 of A to B is lost under saturating traffic (x4), then lanes 1, 4, 6
// and 7 (x2). Skew up to 16 words, reversed lanes.
task automatic test_degrade();
  longint prior;
  longint unsigned markers;
  int unsigned open_packets;
  for (int d = 0; d < 2; d++) begin
    env.lane[d].randomize_skew(16);
    env.lane[d].skew[d] = 16;
    env.lane[d].gap_pct = 1;
  end
  env.lane[0].reverse_lanes();
  bring_up();
  run_loaded(3000, 64, 64, 32, 1, 1024);

  // First loss, inside packets on the wire
  open_packets = 0;
  foreach (env.monitor[0].wire_pkt[c]) if (env.monitor[0].wire_pkt[c] != null) open_packets++;
  $display("[%0d] lane 2 of A to B lost with %0d packets open on the wire", tb_cycle, open_packets);
  if (open_packets == 0) tb_fail("no packet open on the wire at the lane loss");
  prior = env.monitor[0].activations;
  env.lane[0].kill(2);
  wait_relink(0, prior, 100000);
  if (env.monitor[0].used_lanes != 4)
    tb_fail($sformatf("A to B runs at x%0d after one lane lost", env.monitor[0].used_lanes));
  check_widths(0, WidthX4, WidthX8);
  check_widths(1, WidthX8, WidthX4);
  check_lane_sets(0);
  run_loaded(4000, 64, 64, 32, 1, 1024);

  // Second loss, two of the lanes in use among them
  open_packets = 0;
  foreach (env.monitor[0].wire_pkt[c]) if (env.monitor[0].wire_pkt[c] != null) open_packets++;
  $display("[%0d] lanes 1, 4, 6 and 7 of A to B lost with %0d packets open", tb_cycle,
           open_packets);
  prior = env.monitor[0].activations;
  foreach (env.lane[0].killed[n]) if (n inside {1, 4, 6, 7}) env.lane[0].kill(n);
  wait_relink(0, prior, 100000);
  if (env.monitor[0].used_lanes != 2)
    tb_fail($sformatf("A to B runs at x%0d with three lanes left", env.monitor[0].used_lanes));
  check_widths(0, WidthX2, WidthX8);
  check_widths(1, WidthX8, WidthX2);
  check_lane_sets(0);

  // Long enough at x2 for one marker, 4,096 slots of four columns
  markers = env.monitor[0].markers;
  run_loaded(17000, 64, 64, 32, 1, 1024);
  if (env.monitor[0].markers == markers) tb_fail("no marker checked at x2");
  finish_test();
endtask

// =============================================================================
// Retrain during a replay
// =============================================================================

task automatic run_retrain_in_replay(bit by_lane);
  longint prior, start;
  bit [SeqW-1:0] target;
  bit [31:0] ctrl;
  tb_apb_req req;
  bring_up();
  run_loaded(2000, 64, 64, 32, 64, 512);
  target = SeqW'(env.monitor[0].next_seq + 16);
  env.lane[0].corrupt_seq = int'(target);
  start = tb_cycle;
  while (env.monitor[0].replayed_flits == 0) begin
    if (tb_cycle - start > 3000) tb_fail("no replay after the corrupted flit");
    for (int i = 0; i < 2; i++) top_up(i, 64, 64, 32, 64, 512, 10);
    cycles(1);
  end
  cycles(4 + $urandom % 16);

  // Retrain while the replay is on the wire
  prior = env.monitor[0].activations;
  $display("[%0d] retrain by %s after %0d replayed flits", tb_cycle,
           by_lane ? "loss of lane 6" : "CTRL.RETRAIN on A", env.monitor[0].replayed_flits);
  if (by_lane) env.lane[0].kill(6);
  else req = env.apb[0].post(1, RegCtrl, 32'h3);
  start = tb_cycle;
  while (env.monitor[0].active) begin
    if (tb_cycle - start > 2000) tb_fail("A to B did not leave the active state");
    cycles(1);
  end
  $display("[%0d] A to B stopped, last data flit %s, %0d replayed flits", tb_cycle,
           env.monitor[0].last_data_replayed ? "replayed" : "new", env.monitor[0].replayed_flits);
  if (!env.monitor[0].last_data_replayed) tb_fail("the replay was over before the retrain");
  wait_relink(0, prior, 100000);
  check_count_min(0, EvRetrain, 1, "retrain");
  if (by_lane) begin
    check_widths(0, WidthX4, WidthX8);
  end else begin
    apb_read(0, RegCtrl, ctrl);
    if (ctrl != 32'h1) tb_fail($sformatf("CTRL reads %h after a retrain request", ctrl));
  end
  run_loaded(3000, 64, 64, 32, 64, 512);
  finish_test();
endtask

// =============================================================================
// NAK of the flit that carries a channel's last credit update
// =============================================================================

// B gives channel 33 a window of one cell (reservation 1, share 0), so every
// update of the channel is its last one while A waits at zero credit
localparam int unsigned LastCreditChan = 33;

// With follow set, the repeat of the update is hit as well, so only the
// calendar can repair it. The bound then is the NAK path (10 cycles), both
// wires (192), the calendar sweep after a NAK (512 headers) and the grant
// (16), 730 cycles.
task automatic test_nak_last_credit(bit follow);
  longint corrupt_cycle, resume_cycle, lag, max_lag = 0, clean_max = 0;
  longint unsigned consumed;
  int unsigned rounds = 8;
  reset_both();
  cycles(2);
  apb_write(1, RegChanSel, LastCreditChan);
  apb_write(1, RegChanResv, 1);
  apb_write(1, RegShareShift, 15);
  wait_link_up(200000);
  cycles(600);
  model_progress();

  for (int k = 0; k < 300; k++)
    env.source[0].push(tb_packet::make(8'(LastCreditChan), 1'b0, 1 + $urandom % 32));
  for (int t = 0; t < 400 && env.monitor[0].consumed_abs[LastCreditChan] < 8; t++) cycles(50);

  for (int round = 0; round < 2 * rounds; round++) begin
    bit armed = round % 2 == 1;
    longint start = tb_cycle;

    // Reverse data in the first half of the rounds, so that the hit flit is a
    // data flit and is replayed
    if (round < rounds) top_up(1, 32, 100, 16, 64, 512, 0);

    // Wait at zero credit, as far as the limits sent show
    while (env.monitor[0].limit_abs[LastCreditChan] != env.monitor[0].consumed_abs[LastCreditChan]) begin
      if (tb_cycle - start > 5000) tb_fail("channel never at zero credit");
      cycles(1);
    end
    consumed = env.monitor[0].consumed_abs[LastCreditChan];
    if (armed) begin
      env.lane[1].corrupt_cred_chan = LastCreditChan;
      env.lane[1].corrupt_cred_follow = follow;
    end

    // Its next update leaves B
    while (env.monitor[0].limit_abs[LastCreditChan] == consumed) begin
      if (tb_cycle - start > 5000) tb_fail("no credit update for the channel");
      cycles(1);
    end
    corrupt_cycle = tb_cycle;
    if (armed) begin
      if (env.lane[1].corrupt_cred_chan >= 0) tb_fail("update not hit");
      corrupt_cycle = env.lane[1].corrupt_cycles[$];
      $display("[%0d] round %0d: update of chan %0d hit in a %s flit", corrupt_cycle, round,
               LastCreditChan, env.lane[1].corrupt_hdrs[$].ftype[FtDataBit] ? "data" : "idle");
    end

    // A sends the channel's next record
    while (env.monitor[0].consumed_abs[LastCreditChan] == consumed) begin
      if (tb_cycle - start > 5000) tb_fail("channel never recovered");
      cycles(1);
    end
    resume_cycle = tb_cycle;
    lag = resume_cycle - (corrupt_cycle + env.lane[1].delay);
    $display("round %0d %s: update at A %0d, next record %0d, lag %0d", round,
             armed ? "hit" : "clean", corrupt_cycle + env.lane[1].delay, resume_cycle, lag);
    if (armed && lag > max_lag) max_lag = lag;
    if (!armed && lag > clean_max) clean_max = lag;
  end
  check_count_min(0, EvCrcErr, rounds * (1 + follow), "crc_err");
  if (env.lane[1].corrupt_cred_follow != 0) tb_fail("repeat of the update never seen");
  report_figure("credit_update_to_record_clean", real'(clean_max), "cycles");
  if (follow) measure("credit_recovery_update_and_repeat_lost", real'(max_lag), "cycles", 730.0, 1);
  else measure("credit_recovery_after_nak", real'(max_lag), "cycles", 224.0, 1);
  finish_test();
endtask

// =============================================================================
// Replay limit
// =============================================================================

// Clears the error log, INT_STATUS and the counters that the test reads
task automatic clear_error_state(int unsigned inst);
  apb_write(inst, RegErrLog, 0);
  apb_write(inst, RegIntStatus, IntAll);
  foreach (LoggedCounters[k]) apb_write(inst, count_addr(LoggedCounters[k]), 0);
  for (int k = EvReplay; k <= EvRetrain; k++) apb_write(inst, count_addr(k), 0);
endtask

// Logged errors since the last clear, summed over their counters
task automatic logged_errors(int unsigned inst, output longint unsigned total);
  bit [31:0] value;
  total = 0;
  foreach (LoggedCounters[k]) begin
    read_count(inst, LoggedCounters[k], value);
    total += value;
  end
endtask

// ERR_LOG and ERR_INFO against the first error the stimulus must log, with
// MORE equal to the other logged errors that the counters hold
task automatic check_err_log(int unsigned inst, bit expect_valid, int unsigned kind,
                             bit [SeqW-1:0] seq);
  bit [31:0] err_log, info;
  longint unsigned total;
  apb_read(inst, RegErrLog, err_log);
  apb_read(inst, RegErrInfo, info);
  logged_errors(inst, total);
  $display("inst %0d ERR_LOG %h ERR_INFO %h, %0d logged errors counted", inst, err_log, info, total);
  if (!expect_valid) begin
    if (err_log != 0 || total != 0)
      tb_fail($sformatf("inst %0d ERR_LOG %h with %0d logged errors, expected none", inst, err_log,
                        total));
    return;
  end
  if (!err_log[31] || err_log[26:24] != 3'(kind))
    tb_fail($sformatf("inst %0d ERR_LOG %h, expected kind %0d first", inst, err_log, kind));
  if (longint'(err_log[15:0]) != (total > 65536 ? 65535 : total - 1))
    tb_fail($sformatf("inst %0d ERR_LOG MORE %0d with %0d logged errors counted", inst, err_log[15:0],
                      total));
  if (!info[31] || info[25:16] != seq)
    tb_fail($sformatf("inst %0d ERR_INFO %h, expected sequence %0d", inst, info, seq));
endtask

// Cycle at which the error log of inst first reads valid
task automatic poll_err_log(int unsigned inst, inout longint seen);
  bit [31:0] err_log, info;
  if (seen >= 0) return;
  apb_read(inst, RegErrLog, err_log);
  if (!err_log[31]) return;
  apb_read(inst, RegErrInfo, info);
  seen = tb_cycle;
  $display("[%0d] inst %0d ERR_LOG %h ERR_INFO %h, dir %0d next sequence %0d", tb_cycle, inst,
           err_log, info, 1 - inst, env.monitor[1-inst].next_seq);
endtask

// Every data flit of A to B is hit until A passes a replay limit of 3. B
// logs the first hit as a CRC error. The replay limit and the retrain are
// counted and raise interrupts but are not logged. A receives only good
// flits in order, so it logs nothing. B's flits still in A's receive check
// when A leaves the active state are dropped without a sequence error.
task automatic test_replay_limit();
  longint prior, start, seen[2] = '{-1, -1};
  bit [31:0] value;
  bring_up();
  apb_write(0, RegReplayLimit, 3);
  apb_write(0, RegIntEnable, 32'h1 << IntReplayLimit);
  run_loaded(1000, 40, 0, 16, 64, 600);
  for (int i = 0; i < 2; i++) clear_error_state(i);
  cycles(4);
  if (irq[0]) tb_fail("A irq high after INT_STATUS was cleared");

  prior = env.monitor[0].activations;
  env.monitor[1].resume_seen = 0;
  env.lane[0].corrupt_all_data = 1;
  start = tb_cycle;
  while (env.monitor[0].active) begin
    if (tb_cycle - start > 20000) tb_fail("no retrain with every data flit hit");
    for (int i = 0; i < 2; i++) top_up(i, 40, 0, 16, 64, 600, 10);
    for (int i = 0; i < 2; i++) poll_err_log(i, seen[i]);
    cycles(10);
  end
  env.lane[0].corrupt_all_data = 0;
  if (env.lane[0].corrupt_done == 0) tb_fail("no data flit hit");
  $display("[%0d] A to B stopped after %0d cycles and %0d hit flits, the first %0d at cycle %0d",
           tb_cycle, tb_cycle - start, env.lane[0].corrupt_done, env.lane[0].corrupt_hdrs[0].seq,
           env.lane[0].corrupt_cycles[0]);

  // Back to active, then loaded
  start = tb_cycle;
  while (env.monitor[0].activations <= prior || tb_cycle - start < 3000) begin
    if (tb_cycle - start > 100000) tb_fail("A to B did not come back within 100000 cycles");
    for (int i = 0; i < 2; i++) top_up(i, 40, 0, 16, 64, 600, 10);
    poll_err_log(0, seen[0]);
    cycles(10);
  end
  wait_link_up(100000);

  check_count(0, EvReplayLimit, 1, "replay_limit");
  check_count_min(0, EvReplay, 4, "replay");
  check_count_min(0, EvRetrain, 1, "retrain");
  check_count_min(1, EvCrcErr, 4, "crc_err");
  apb_read(0, RegIntStatus, value);
  $display("A INT_STATUS %h", value);
  if (!value[IntReplayLimit] || !value[IntRetrain])
    tb_fail($sformatf("A INT_STATUS %h without replay_limit and retrain", value));
  if (!irq[0]) tb_fail("A irq low with replay_limit enabled and set");
  apb_write(0, RegIntStatus, 32'h1 << IntReplayLimit);
  cycles(4);
  if (irq[0]) tb_fail("A irq still high after INT_STATUS was cleared");
  apb_read(0, RegIntStatus, value);
  if (value[IntReplayLimit] || !value[IntRetrain])
    tb_fail($sformatf("A INT_STATUS %h after clearing replay_limit alone", value));
  check_err_log(1, 1, IntCrcErr, env.lane[0].corrupt_hdrs[0].seq);
  if (!env.monitor[1].resume_seen) tb_fail("B to A did not resume");
  $display("B's first flit after the resume: type %h seq %0d", env.monitor[1].resume_hdr.ftype,
           env.monitor[1].resume_hdr.seq);
  if (env.monitor[1].resume_hdr.ftype[FtDataBit])
    tb_fail("B's first flit after the resume is not an idle flit naming the go-back point");
  check_count(0, EvCrcErr, 0, "crc_err");
  check_count(0, EvSeqErr, 0, "seq_err");
  check_err_log(0, 0, 0, '0);

  // A clear empties B's log and its detail for good on a clean link
  apb_write(1, RegErrLog, 0);
  run_loaded(1000, 40, 0, 16, 64, 600);
  for (int i = 0; i < 2; i++) begin
    apb_read(i, RegErrLog, value);
    if (value != 0) tb_fail($sformatf("inst %0d ERR_LOG %h on a clean link", i, value));
    apb_read(i, RegErrInfo, value);
    if (value != 0) tb_fail($sformatf("inst %0d ERR_INFO %h on a clean link", i, value));
  end
  finish_test();
endtask

// =============================================================================
// Release of the flit held in the replay output during a PHY stall
// =============================================================================

// A flit at A's transmit pins, taken by the PHY in the cycle after the scan
typedef struct {
  longint       cycle;
  mc_link_hdr_t hdr;
} tb_sent_t;

// First good flit of B at A's receive pins since the scan started
task automatic scan_first_ack(ref longint ack_cycle, ref bit [SeqW-1:0] ack_value);
  mc_link_hdr_t hdr;
  if (ack_cycle >= 0 || !(&phy_rx_valid[0]) || phy_rx_data[0][3:0] == FT_TRAIN) return;
  if (32'(tb_flit_crc(phy_rx_data[0][CrcLo-1:0])) != phy_rx_data[0][FlitW-1:CrcLo]) return;
  hdr = mc_link_hdr_t'(phy_rx_data[0][63:0]);
  ack_cycle = tb_cycle;
  ack_value = hdr.ack;
endtask

// PHY ready of A, held by the test and set in the lane model as well, so that
// the wire monitor and the DUT see the same handshake. The port follows
// through a continuous assignment, so a read in the same time step still
// returns the old value.
task automatic set_phy_ready_a(bit ready);
  env.phy_tx_ready[0] = ready;
  phy_ready_test[0]   = ready;
  phy_ready_held[0]   = 1'b1;
endtask

// The model's registered copy takes over once it holds the same value
task automatic release_phy_ready_a();
  set_phy_ready_a(1);
  while (phy_ready_model[0] !== 1'b1) cycles(1);
  phy_ready_held[0] = 1'b0;
endtask

// A's replay timer resends flits that B already holds while every flit of B
// to A is hit. The first good acknowledge then releases them during a PHY
// stall of A. At the stall, the PHY register, both framer stages and the
// replay output register hold one flit each, so when the acknowledge reaches
// mc_replay inside the stall, the first four flits after it are released
// resends and the fourth is the one held in the replay output. A fifth would
// be a released flit loaded after the acknowledge. The stall start is swept
// across the arrival of that acknowledge, one offset per burst.
task automatic test_replay_release_stall();
  int          first_offset = -8, last_offset = 23;
  int          stall_cycles = 32;

  // The acknowledge reaches mc_replay within this many cycles of its lane
  // word, the NAK path bound of the protocol chapter
  int          ack_path = 12;
  int unsigned reached = 0, ack_in_stall = 0, replaying = 0;
  int          latest_reached = first_offset - 1;
  bit [31:0]   value;
  longint unsigned data_rx, sent;
  longint      stall_start, stall_end, ack_cycle;
  bit [SeqW-1:0] ack_value;
  tb_sent_t    after[$];
  int unsigned released;
  bit          in_replay;
  // +stall_first and +stall_last narrow the sweep
  void'($value$plusargs("stall_first=%d", first_offset));
  void'($value$plusargs("stall_last=%d", last_offset));
  bring_up();
  apb_write(0, RegReplayLimit, 255);
  apb_write(0, RegReplayTimer, 300);
  for (int k = EvCrcErr; k <= EvNakTx; k++) apb_write(1, count_addr(k), 0);
  apb_write(1, count_addr(EvDataRx), 0);
  data_rx = env.monitor[0].data_flits;

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    ack_cycle = -1;
    after.delete();
    released  = 0;
    in_replay = 0;
    run_loaded(600, 64, 0, 16, 256, 1024);

    // Acknowledges lost for longer than the replay timer
    env.lane[1].corrupt_all_flits = 1;
    for (int t = 0; t < 450; t += 50) begin
      top_up(0, 64, 0, 16, 256, 1024, 10);
      cycles(50);
    end
    env.lane[1].corrupt_all_flits = 0;
    stall_start = tb_cycle + longint'(env.lane[1].delay) + offset;
    stall_end = stall_start + stall_cycles;

    // Stall, then the flits that leave after it
    while (after.size() < 6) begin
      bit ready = !(tb_cycle >= stall_start && tb_cycle < stall_end);
      if (tb_cycle > stall_end + 200) tb_fail("A sent no flits after the stall");
      if (tb_cycle == stall_start) in_replay = env.monitor[0].last_data_replayed;
      set_phy_ready_a(ready);
      scan_first_ack(ack_cycle, ack_value);
      if (tb_cycle >= stall_end && phy_tx_valid[0] && ready && phy_tx_data[0][3:0] != FT_TRAIN)
        after.push_back('{tb_cycle, mc_link_hdr_t'(phy_tx_data[0][63:0])});
      cycles(1);
    end
    release_phy_ready_a();
    if (ack_cycle < 0) tb_fail("no good flit of B reached A after the hits");

    // Released resends at the head of the flits after the stall
    foreach (after[i]) begin
      int unsigned behind = (ack_value - after[i].hdr.seq) % 1024;
      if (!(after[i].hdr.ftype inside {FT_DATA, FT_DATA_NAK}) || behind < 1 ||
          behind > CFG_A.replay_window)
        break;
      released++;
    end
    $display("[%0d] offset %0d: stall %0d to %0d, acknowledge %0d at %0d, %s, %0d released flits after the stall",
             tb_cycle, offset, stall_start, stall_end - 1, ack_value, ack_cycle,
             in_replay ? "replaying" : "not replaying", released);
    if (in_replay) replaying++;
    if (ack_cycle + ack_path < stall_end) begin
      ack_in_stall++;
      if (released > 4)
        tb_fail($sformatf("%0d released flits after the stall, at most 4 were loaded before the acknowledge",
                          released));
    end
    if (released == 4 && ack_cycle + ack_path < stall_end) begin
      reached++;
      latest_reached = offset;
      $display("[%0d] A sends data flit %0d, held in the replay output while acknowledge %0d released it",
               after[3].cycle, after[3].hdr.seq, ack_value);
    end
  end

  // B discarded every resend and held flit as a duplicate. Release records
  // can still leave A after the drain, so B's count is compared with the new
  // data flits sent before a quiet time longer than the one-way delay.
  drain(400000);
  sent = env.monitor[0].data_flits;
  for (int t = 0; t < 100; t++) begin
    sent = env.monitor[0].data_flits;
    cycles(400);
    if (env.monitor[0].data_flits == sent) break;
  end
  if (env.monitor[0].data_flits != sent) tb_fail("A still sends new data flits after the drain");
  check_count(1, EvCrcErr, 0, "crc_err");
  check_count(1, EvSeqErr, 0, "seq_err");
  check_count(1, EvNakTx, 0, "nak_tx");
  read_count(1, EvDataRx, value);
  $display("B data_rx %0d, new data flits sent %0d", value, sent - data_rx);
  if (longint'(value) != sent - data_rx)
    tb_fail($sformatf("B accepted %0d data flits, A sent %0d new ones", value, sent - data_rx));
  report_figure("held_flit_releases", real'(reached), "bursts");
  report_figure("latest_stall_offset_with_held_release", real'(latest_reached), "cycles");
  $display("%0d of %0d bursts replaying at the stall, %0d with the acknowledge at mc_replay before the stall ended, %0d held flits released",
           replaying, last_offset - first_offset + 1, ack_in_stall, reached);
  if (reached == 0)
    tb_fail("no flit held in the replay output was released during a stall, so the case was not reached");
  finish_test();
endtask

// =============================================================================
// Retrain on the peer's trailing exchange words
// =============================================================================

// Round of each end as its own lane words show it. A round starts with the
// first training word on the transmit lanes after anything else, and its
// first exchange word must follow a training word of the peer on the
// receive lanes since then. Kind -2 stands for nothing sent since reset.
longint      round_start[2];
longint      peer_train_at[2] = '{-1, -1};
int          tx_kind[2] = '{-2, -2};
int          rx_kind[2] = '{-1, -1};
bit          exchange_sent[2];
int unsigned exchange_rounds[2];
int unsigned trailing_retrains[2];

function automatic void watch_round(int unsigned i);
  int kind;
  for (int n = 0; n < Lanes; n++)
    if (phy_rx_valid[i][n] && tb_word_kind(phy_rx_data[i][n*LaneW+:LaneW]) == 0)
      peer_train_at[i] = tb_cycle;
  if (phy_rx_valid[i] != '0)
    rx_kind[i] = tb_column_kind(phy_rx_data[i], phy_rx_valid[i]);

  if (!rst_n[i]) begin
    tx_kind[i] = -2;
    return;
  end
  if (!(phy_tx_valid[i] && phy_tx_ready[i])) return;
  kind = tb_column_kind(phy_tx_data[i], '1);

  // A retrain from the active state while the peer's exchange words arrive
  if (kind == 0 && tx_kind[i] == -1 && rx_kind[i] == 1) begin
    trailing_retrains[i]++;
    $display("[%0d] inst %0d retrains with exchange words of its peer on its receive lanes",
             tb_cycle, i);
  end
  if (kind == 0 && tx_kind[i] != 0) begin
    round_start[i]   = tb_cycle;
    exchange_sent[i] = 0;
  end
  if (kind == 1 && !exchange_sent[i]) begin
    exchange_sent[i] = 1;
    exchange_rounds[i]++;
    if (peer_train_at[i] < round_start[i])
      tb_fail($sformatf("inst %0d sends exchange words in a round that started at cycle %0d, and the last training word of its peer arrived at cycle %0d",
                        i, round_start[i], peer_train_at[i]));
  end
  tx_kind[i] = kind;
endfunction

task automatic watch_rounds();
  forever begin
    cycles(1);
    for (int i = 0; i < 2; i++) watch_round(i);
  end
endtask

// Cycles from the later end's first flit to CTRL.RETRAIN on the earlier one.
// Its exchange words reach the earlier end for one lane delay after that.
localparam int unsigned TrailingOffsets[6] = '{0, 12, 24, 36, 48, 60};

// Every exchange word on the lanes carries seen set, which a receiver must
// ignore. The end that went active first retrains while the peer's last
// exchange words are still on its lanes, and must wait in Discover for a
// training word of the peer's new round. Each request is one retrain and one
// resume on each end.
task automatic test_retrain_seen_exchange();
  longint    prior[2], active_at[2], start;
  int unsigned first;
  int unsigned rounds = $size(TrailingOffsets);
  tb_apb_req request;
  for (int d = 0; d < 2; d++) env.lane[d].seen_in_exchange = 1;
  fork
    watch_rounds();
  join_none
  reset_both();
  prior = '{0, 0};

  foreach (TrailingOffsets[round]) begin
    start = tb_cycle;
    active_at = '{-1, -1};
    while (active_at[0] < 0 || active_at[1] < 0) begin
      if (tb_cycle - start > 200000) tb_fail($sformatf("round %0d: link not active again", round));
      for (int i = 0; i < 2; i++)
        if (active_at[i] < 0 && env.monitor[i].activations > prior[i]) active_at[i] = tb_cycle;
      cycles(1);
    end
    first = active_at[0] <= active_at[1] ? 0 : 1;
    for (int i = 0; i < 2; i++) send_random(i, 20, 0, 32, 1, 1024, 10);
    cycles(TrailingOffsets[round]);
    for (int i = 0; i < 2; i++) prior[i] = env.monitor[i].activations;
    $display("[%0d] round %0d: CTRL.RETRAIN on inst %0d, %0d cycles after its first flit and %0d after its peer's",
             tb_cycle, round, first, tb_cycle - active_at[first], tb_cycle - active_at[1-first]);
    request = env.apb[first].post(1, RegCtrl, 32'h3);
  end
  apb_wait(request);
  wait_link_up(200000);

  // Traffic after the last resume
  for (int i = 0; i < 2; i++) send_random(i, 100, 0, 64, 1, 1024, 10);
  drain(400000);
  cycles(2000);
  $display("seen set in %0d and %0d exchange words, retrains on trailing exchange words: inst 0 %0d, inst 1 %0d",
           env.lane[0].seen_words, env.lane[1].seen_words, trailing_retrains[0],
           trailing_retrains[1]);
  for (int d = 0; d < 2; d++)
    if (env.lane[d].seen_words == 0)
      tb_fail($sformatf("dir %0d: no exchange word carried seen", d));
  if (trailing_retrains[0] + trailing_retrains[1] == 0)
    tb_fail("no retrain began with exchange words of the peer on the receive lanes");
  for (int i = 0; i < 2; i++) begin
    if (exchange_rounds[i] < rounds + 1)
      tb_fail($sformatf("inst %0d sent exchange words in %0d rounds, expected at least %0d", i,
                        exchange_rounds[i], rounds + 1));
    if (env.monitor[i].activations != rounds + 1 || env.monitor[i].epoch != 1)
      tb_fail($sformatf("dir %0d: %0d activations in %0d epochs, expected %0d in one", i,
                        env.monitor[i].activations, env.monitor[i].epoch, rounds + 1));
    check_count(i, EvRetrain, rounds, "retrain");
    check_count(i, EvLinkUp, rounds + 1, "link_up");
    check_count(i, EvLinkDown, rounds, "link_down");
    check_count(i, EvTrainTimeout, 0, "train_timeout");
    if (env.model.lost[i] != 0 || env.model.aborted[i] != 0 || env.model.skipped[i] != 0 ||
        env.model.delivered[i] != env.model.accepted[i])
      tb_fail($sformatf("dir %0d: %0d of %0d packets delivered, %0d lost, %0d aborted, %0d skipped",
                        i, env.model.delivered[i], env.model.accepted[i], env.model.lost[i],
                        env.model.aborted[i], env.model.skipped[i]));
  end
  finish_test();
endtask
