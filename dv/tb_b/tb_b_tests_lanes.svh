// =============================================================================
// tb_b_tests_lanes.svh : build B lane loss, degrade and bit error tests
// =============================================================================

localparam bit [11:0]   RegLaneMap   = 12'h010;
localparam int unsigned QuietCycles  = 300;
localparam int unsigned RelinkLimit  = 100000;
localparam bit [31:0]   LinkIntMask  = 32'h0000_07E0;

longint unsigned log_base[2][6];

// =============================================================================
// Link steps
// =============================================================================

// The record check of the wire monitor runs only while the peer monitor has
// started its epoch. The return direction of build B carries no flits, so
// its monitor never does, and it is started here once the link is up. It is
// left off where mc_top_tx retrains first, because the sideband monitor then
// drops the credits of the normal frames that mc_top_rx still sends, while
// mc_top_tx applies them.
task automatic lanes_bring_up(bit record_check);
  bring_up();
  if (record_check) env.monitor[1].expect_init = 0;
  else $display("record check of the wire monitor off, mc_top_tx retrains first");
  for (int i = 0; i < 2; i++) apb_write(i, RegIntStatus, IntAll);
endtask

// Keeps at least level packets waiting at the source
function automatic void top_up(int unsigned level, int unsigned first_chan, int unsigned chans,
                               int unsigned min_len, int unsigned max_len);
  while (env.source[0].pending_count < level)
    send_random(1, first_chan, chans, min_len, max_len, 10);
endfunction

task automatic keep_loaded(int unsigned n, int unsigned level, int unsigned first_chan,
                           int unsigned chans, int unsigned min_len, int unsigned max_len);
  for (int t = 0; t < n; t += 50) begin
    top_up(level, first_chan, chans, min_len, max_len);
    cycles(50);
  end
endtask

// Forward flits stop and start again after a retrain
task automatic wait_resume(longint prior, string step);
  longint start = tb_cycle;
  while (env.monitor[0].activations <= prior) begin
    if (tb_cycle - start > RelinkLimit)
      tb_fail($sformatf("%s: no retrain within %0d cycles", step, RelinkLimit));
    cycles(8);
  end
  wait_link_up(RelinkLimit);
  $display("[%0d] %s: link active again after %0d cycles", tb_cycle, step, tb_cycle - start);
endtask

function automatic int unsigned open_on_wire();
  int unsigned count = 0;
  foreach (env.monitor[0].wire_pkt[c]) if (env.monitor[0].wire_pkt[c] != null) count++;
  return count;
endfunction

// =============================================================================
// Link status
// =============================================================================

function automatic bit [Lanes-1:0] live_lanes();
  bit [Lanes-1:0] live = '0;
  for (int n = 0; n < Lanes; n++) live[n] = !env.lane[0].killed[n];
  return live;
endfunction

// Width rule of the training chapter: all eight, four of four to seven, two
// of two or three
function automatic int unsigned width_of(bit [Lanes-1:0] live);
  int unsigned count = $countones(live);
  return count == Lanes ? 8 : count >= 4 ? 4 : count >= 2 ? 2 : 0;
endfunction

function automatic int unsigned status_width(int unsigned width);
  return width == 8 ? WidthX8 : width == 4 ? WidthX4 : width == 2 ? WidthX2 : 0;
endfunction

// STATUS and LANE_MAP of both tops against the lanes the lane model leaves
// alive. Logical lane k rides the k-th lowest live transmit lane, and
// mc_top_rx numbers its lanes after the lane model's map.
task automatic check_link_status(string step);
  bit [Lanes-1:0] live = live_lanes();
  bit [Lanes-1:0] live_rx = '0;
  int unsigned width = width_of(live);
  int unsigned code = status_width(width);
  int unsigned logical = 0;
  bit [23:0] map = '0;
  bit [31:0] status, lane_map;

  for (int n = 0; n < Lanes; n++) begin
    int unsigned rx_lane = env.lane[0].lane_map[n];
    if (!live[n]) continue;
    live_rx[rx_lane] = 1;
    if (logical < width) map[3*rx_lane+:3] = 3'(logical);
    logical++;
  end
  if (env.monitor[0].used_lanes != width)
    tb_fail($sformatf("%s: flits at x%0d with %0d live lanes", step, env.monitor[0].used_lanes,
                      $countones(live)));

  apb_read(InstTx, RegStatus, status);
  $display("%s: mc_top_tx STATUS %h, live transmit lanes %h", step, status, live);
  if (status[2:0] != StateActive || status[5:4] != code || status[7:6] != 0 ||
      status[15:8] != live || status[23:16] != 0)
    tb_fail($sformatf(
            "%s: mc_top_tx STATUS %h, expected state %0d, TX_WIDTH %0d, TX_LANES %h",
            step,
            status,
            StateActive,
            code,
            live
            ));
  apb_read(InstTx, RegLaneMap, lane_map);
  if (lane_map != 0) tb_fail($sformatf("%s: mc_top_tx LANE_MAP %h", step, lane_map));

  apb_read(InstRx, RegStatus, status);
  apb_read(InstRx, RegLaneMap, lane_map);
  $display("%s: mc_top_rx STATUS %h LANE_MAP %h, live receive lanes %h", step, status, lane_map,
           live_rx);
  if (status[2:0] != StateActive || status[5:4] != 0 || status[7:6] != code ||
      status[15:8] != 0 || status[23:16] != live_rx)
    tb_fail($sformatf(
            "%s: mc_top_rx STATUS %h, expected state %0d, RX_WIDTH %0d, RX_LANES %h",
            step,
            status,
            StateActive,
            code,
            live_rx
            ));
  if (lane_map[23:0] != map)
    tb_fail($sformatf("%s: mc_top_rx LANE_MAP %h, expected %h", step, lane_map, map));
endtask

// Retrain and degrade counters, the same at both tops
task automatic check_link_events(int unsigned retrains, int unsigned degrades, string step);
  $display("%s: expecting %0d retrains and %0d degrades at each top", step, retrains, degrades);
  for (int i = 0; i < 2; i++) begin
    check_count(i, EvRetrain, retrains, "retrain");
    check_count(i, EvLinkUp, retrains + 1, "link_up");
    check_count(i, EvLinkDown, retrains, "link_down");
    check_count(i, EvDegrade, degrades, "degrade");
    check_count(i, EvTrainTimeout, 0, "train_timeout");
  end
endtask

// Link event bits of INT_STATUS at both tops since their last clear, which
// are then cleared
task automatic check_link_interrupts(bit degraded, bit replay_limit, string step);
  bit [31:0] status, expected;
  for (int i = 0; i < 2; i++) begin
    expected = (32'h1 << IntLinkUp) | (32'h1 << IntLinkDown) | (32'h1 << IntRetrain);
    if (degraded) expected |= 32'h1 << IntDegrade;
    if (replay_limit && i == InstTx) expected |= 32'h1 << IntReplayLimit;
    apb_read(i, RegIntStatus, status);
    $display("%s: inst %0d INT_STATUS %h", step, i, status);
    if ((status & LinkIntMask) != expected)
      tb_fail($sformatf("%s: inst %0d INT_STATUS %h, expected %h in bits 10:5", step, i, status,
                        expected));
    apb_write(i, RegIntStatus, LinkIntMask);
  end
endtask

// Data flits accepted by mc_top_rx against the new ones on the wire, taken
// once no new flit has left for longer than the lane delay, because idle
// credit releases can still leave after the drain. Without a retrain no
// flit is lost inside mc_top_tx, so data_tx is checked as well.
task automatic check_data_flits(bit with_data_tx);
  longint unsigned sent;
  bit [31:0] accepted;
  for (int t = 0; t < 100; t++) begin
    sent = env.monitor[0].data_flits;
    cycles(400);
    if (env.monitor[0].data_flits == sent) break;
  end
  if (env.monitor[0].data_flits != sent) tb_fail("mc_top_tx still sends new data flits");
  read_count(InstRx, EvDataRx, accepted);
  $display("data_rx %0d, new data flits sent %0d, replayed %0d", accepted, sent,
           env.monitor[0].replayed_flits);
  if (longint'(accepted) != sent)
    tb_fail($sformatf("mc_top_rx accepted %0d data flits, %0d were sent", accepted, sent));
  if (with_data_tx)
    check_count(InstTx, EvDataTx, sent + env.monitor[0].replayed_flits, "data_tx");
endtask

// Delivery exactly once, with nothing lost or aborted, then the common end
task automatic finish_lanes_test(bit with_data_tx);
  drain(400000);
  if (env.model.lost[0] != 0 || env.model.aborted[0] != 0 || env.model.skipped[0] != 0)
    tb_fail($sformatf(
            "%0d packets lost, %0d aborted and %0d skipped without a reset",
            env.model.lost[0],
            env.model.aborted[0],
            env.model.skipped[0]
            ));
  if (env.model.delivered[0] != env.model.accepted[0])
    tb_fail($sformatf(
            "%0d packets delivered of %0d accepted", env.model.delivered[0], env.model.accepted[0]
            ));
  check_data_flits(with_data_tx);
  finish_test();
endtask

// =============================================================================
// Error log
// =============================================================================

// Logged errors of each KIND, zero where the top lacks the counter
task automatic read_logged(int unsigned inst, output longint unsigned count[6]);
  bit [31:0] value;
  foreach (LoggedCounters[k]) begin
    count[k] = 0;
    if (!stat_has_counter(inst, LoggedCounters[k])) continue;
    read_count(inst, LoggedCounters[k], value);
    count[k] = value;
  end
endtask

task automatic log_arm(int unsigned inst);
  longint unsigned count[6];
  apb_write(inst, RegErrLog, 32'h0);
  read_logged(inst, count);
  foreach (count[k]) log_base[inst][k] = count[k];
endtask

// ERR_LOG holds the first KIND since the arm and MORE every later one.
// ERR_INFO.CHANNEL is checked when channel is not negative, and SEQ_VALID
// must equal seq_valid, with SEQ checked when seq is not negative.
task automatic log_check(int unsigned inst, int unsigned kind, int channel, bit seq_valid,
                         int seq);
  longint unsigned count[6], sum = 0, more;
  bit [31:0] log_value, info;
  read_logged(inst, count);
  foreach (count[k]) sum += count[k] - log_base[inst][k];
  apb_read(inst, RegErrLog, log_value);
  apb_read(inst, RegErrInfo, info);
  $display("inst %0d ERR_LOG %h ERR_INFO %h, %0d logged errors since the arm", inst, log_value,
           info, sum);
  if (count[kind] == log_base[inst][kind])
    tb_fail($sformatf("inst %0d: no error of KIND %0d counted", inst, kind));
  more = sum - 1 > 16'hFFFF ? 16'hFFFF : sum - 1;
  if (!log_value[31] || log_value[26:24] != kind || log_value[15:0] != more)
    tb_fail($sformatf("inst %0d ERR_LOG %h, expected VALID, KIND %0d and MORE %0d", inst,
                      log_value, kind, more));
  if (info[8] != (channel >= 0) || (channel >= 0 && info[7:0] != channel))
    tb_fail($sformatf("inst %0d ERR_INFO %h, expected CHANNEL %0d", inst, info, channel));
  if (info[31] != seq_valid || (seq >= 0 && info[25:16] != seq))
    tb_fail($sformatf("inst %0d ERR_INFO %h, expected SEQ_VALID %0d and SEQ %0d", inst, info,
                      seq_valid, seq));
endtask

task automatic log_empty(int unsigned inst);
  longint unsigned count[6], sum = 0;
  bit [31:0] log_value, info;
  read_logged(inst, count);
  foreach (count[k]) sum += count[k] - log_base[inst][k];
  apb_read(inst, RegErrLog, log_value);
  apb_read(inst, RegErrInfo, info);
  if (sum != 0 || log_value != 0 || info != 0)
    tb_fail($sformatf("inst %0d: %0d logged errors, ERR_LOG %h, ERR_INFO %h, where none is expected",
                      inst, sum, log_value, info));
endtask

// =============================================================================
// Lane loss and degrade
// =============================================================================

// Lane 2 is lost under load (x4), then lanes 1, 4, 6 and 7 (x2), then every
// lane comes back through CTRL.RETRAIN of mc_top_rx (x8)
task automatic test_lane_loss();
  longint prior;
  int unsigned open_packets;
  bit [31:0] crc_errors;
  env.lane[0].randomize_skew(16);
  env.lane[0].skew[3] = 16;
  env.lane[0].gap_pct = 1;
  env.lane[0].reverse_lanes();
  lanes_bring_up(1);
  check_link_status("bring-up");
  keep_loaded(3000, 64, BulkFirst, BulkChans, 1, 1024);

  // First loss, inside packets
  open_packets = open_on_wire();
  $display("[%0d] lane 2 lost with %0d packets open on the wire", tb_cycle, open_packets);
  if (open_packets == 0) tb_fail("no packet open on the wire at the lane loss");
  prior = env.monitor[0].activations;
  env.lane[0].kill(2);
  wait_resume(prior, "lane 2 lost");
  check_link_status("lane 2 lost");
  check_link_events(1, 1, "lane 2 lost");
  check_link_interrupts(1, 0, "lane 2 lost");
  keep_loaded(4000, 64, BulkFirst, BulkChans, 1, 1024);

  // Second loss, two lanes in use among them
  open_packets = open_on_wire();
  $display("[%0d] lanes 1, 4, 6 and 7 lost with %0d packets open", tb_cycle, open_packets);
  prior = env.monitor[0].activations;
  foreach (env.lane[0].killed[n]) if (n inside {1, 4, 6, 7}) env.lane[0].kill(n);
  wait_resume(prior, "lanes 1, 4, 6 and 7 lost");
  check_link_status("lanes 1, 4, 6 and 7 lost");
  check_link_events(2, 2, "lanes 1, 4, 6 and 7 lost");
  check_link_interrupts(1, 0, "lanes 1, 4, 6 and 7 lost");
  keep_loaded(3000, 64, BulkFirst, BulkChans, 1, 1024);

  // A restored lane is used again only after a retrain
  for (int n = 0; n < Lanes; n++) env.lane[0].restore(n);
  cycles(200);
  if (env.monitor[0].used_lanes != 2) tb_fail("width changed without a retrain");
  prior = env.monitor[0].activations;
  apb_write(InstRx, RegCtrl, 32'h3);
  wait_resume(prior, "lanes restored");
  check_link_status("lanes restored");
  check_link_events(3, 2, "lanes restored");
  check_link_interrupts(0, 0, "lanes restored");
  keep_loaded(2000, 64, BulkFirst, BulkChans, 1, 1024);

  check_count(InstRx, EvMarkerErr, 0, "marker_err");
  read_count(InstRx, EvCrcErr, crc_errors);
  $display("crc_err at mc_top_rx after three retrains with no bit error: %0d", crc_errors);
  finish_lanes_test(0);
endtask

// =============================================================================
// Marker errors
// =============================================================================

// One bad marker counts once. Two in a row on one logical lane reach a
// MARKER_ERR_LIMIT of 2 at mc_top_rx and force a retrain, with no packet
// lost. At x8 logical lane k rides transmit lane k.
task automatic test_marker_errors();
  longint prior;
  int unsigned single_rx, pair_rx;
  bit [31:0] status;
  env.lane[0].randomize_skew(8);
  env.lane[0].reverse_lanes();
  lanes_bring_up(1);
  apb_write(InstRx, RegMarkerLimit, 2);
  single_rx = env.lane[0].lane_map[0];
  pair_rx   = env.lane[0].lane_map[3];
  for (int i = 0; i < 2; i++) log_arm(i);

  // One marker on logical lane 0
  env.lane[0].marker_lane = 0;
  env.lane[0].corrupt_marker_count = 1;
  while (env.lane[0].marker_hits < 1) keep_loaded(500, 20, 0, 16, 1, 600);
  keep_loaded(500, 20, 0, 16, 1, 600);
  check_count(InstRx, EvMarkerErr, 1, "marker_err");
  check_link_events(0, 0, "one bad marker");
  if (env.monitor[0].activations != 1) tb_fail("one bad marker forced a retrain");
  log_check(InstRx, IntMarkerErr, int'(single_rx), 0, -1);
  apb_read(InstRx, RegIntStatus, status);
  if (!status[IntMarkerErr])
    tb_fail($sformatf("mc_top_rx INT_STATUS %h without MARKER_ERR", status));

  // Two markers on logical lane 3
  log_arm(InstRx);
  prior = env.monitor[0].activations;
  env.lane[0].marker_lane = 3;
  env.lane[0].corrupt_marker_count = 2;
  while (env.lane[0].marker_hits < 3) keep_loaded(500, 20, 0, 16, 1, 600);
  wait_resume(prior, "two bad markers");
  check_count(InstRx, EvMarkerErr, 3, "marker_err");
  check_link_events(1, 0, "two bad markers");
  check_link_status("two bad markers");
  check_link_interrupts(0, 0, "two bad markers");
  log_check(InstRx, IntMarkerErr, int'(pair_rx), 0, -1);
  log_empty(InstTx);
  keep_loaded(2000, 20, 0, 16, 1, 600);
  finish_lanes_test(0);
endtask

// =============================================================================
// Random bit errors
// =============================================================================

// Single-bit errors on every lane and bit of the forward flits, recovered by
// go-back-N over the sideband. With a clean sideband every NAK request leaves
// in one frame and arrives.
task automatic test_random_errors();
  bit [31:0] crc_errors;
  sideband_clock_from_seed();
  env.lane[0].randomize_skew(16);
  env.lane[0].gap_pct = 1;
  env.lane[0].reverse_lanes();
  lanes_bring_up(1);
  report_sideband_clock();
  for (int i = 0; i < 2; i++) log_arm(i);
  env.lane[0].error_interval = 1500;
  env.sink[1].ready_pct = 80;
  keep_loaded(25000, 40, 0, 64, 1, 1024);
  env.lane[0].error_interval = 0;
  env.sink[1].ready_pct = 100;
  drain(200000);
  cycles(QuietCycles);

  // Two errors in one flit count once
  read_count(InstRx, EvCrcErr, crc_errors);
  $display("%0d random bit errors, %0d crc_err, %0d flits replayed, NAK frames %0d sent %0d seen",
           env.lane[0].random_errors, crc_errors, env.monitor[0].replayed_flits,
           sb_sent.nak_cycles.size(), sb_seen.nak_cycles.size());
  if (env.lane[0].random_errors < 10) tb_fail("too few bit errors");
  if (crc_errors > env.lane[0].random_errors || crc_errors + 2 < env.lane[0].random_errors)
    tb_fail($sformatf("%0d crc_err for %0d bit errors", crc_errors, env.lane[0].random_errors));
  if (sb_sent.nak_cycles.size() != sb_seen.nak_cycles.size())
    tb_fail("NAK frames lost on a clean sideband");
  check_count(InstRx, EvNakTx, sb_sent.nak_cycles.size(), "nak_tx");
  check_count(InstTx, EvNakRx, sb_seen.nak_cycles.size(), "nak_rx");
  check_count_min(InstTx, EvReplay, 1, "replay");
  check_count(InstTx, EvReplayLimit, 0, "replay_limit");
  check_count(InstTx, EvCrcErr, 0, "sideband crc_err");
  check_count(InstRx, EvMarkerErr, 0, "marker_err");
  check_link_events(0, 0, "random errors");
  log_check(InstRx, IntCrcErr, -1, 1, -1);
  log_empty(InstTx);
  finish_lanes_test(1);
endtask

// =============================================================================
// Replay limit
// =============================================================================

// Every forward data flit is hit until mc_top_tx passes a REPLAY_LIMIT of 3
// and retrains. mc_top_rx logs the first hit as a CRC error with its
// sequence, because every flit before it was accepted.
task automatic test_replay_limit();
  longint prior, start;
  bit [31:0] value;
  lanes_bring_up(0);
  apb_write(InstTx, RegReplayLimit, 3);
  apb_write(InstTx, RegIntEnable, 32'h1 << IntReplayLimit);
  keep_loaded(1000, 40, 0, 16, 64, 600);
  for (int i = 0; i < 2; i++) log_arm(i);
  cycles(4);
  if (irq[InstTx]) tb_fail("mc_top_tx irq high with INT_STATUS cleared");

  prior = env.monitor[0].activations;
  env.lane[0].corrupt_all_data = 1;
  start = tb_cycle;
  while (env.monitor[0].active) begin
    if (tb_cycle - start > 20000) tb_fail("no retrain with every data flit hit");
    top_up(40, 0, 16, 64, 600);
    cycles(10);
  end
  env.lane[0].corrupt_all_data = 0;
  if (env.lane[0].corrupt_done == 0) tb_fail("no data flit hit");
  $display("[%0d] forward flits stopped after %0d cycles and %0d hit flits, the first %0d",
           tb_cycle, tb_cycle - start, env.lane[0].corrupt_done,
           env.lane[0].corrupt_hdrs[0].seq);
  wait_resume(prior, "replay limit");
  keep_loaded(2000, 40, 0, 16, 64, 600);

  check_count(InstTx, EvReplayLimit, 1, "replay_limit");
  check_count_min(InstTx, EvReplay, 4, "replay");
  check_count_min(InstRx, EvCrcErr, 4, "crc_err");
  check_link_events(1, 0, "replay limit");
  check_link_status("replay limit");

  // Only the enabled source drives irq
  if (!irq[InstTx]) tb_fail("mc_top_tx irq low with REPLAY_LIMIT set and enabled");
  apb_write(InstTx, RegIntStatus, 32'h1 << IntReplayLimit);
  cycles(4);
  if (irq[InstTx]) tb_fail("mc_top_tx irq high after REPLAY_LIMIT was cleared");
  apb_read(InstTx, RegIntStatus, value);
  if (value[IntReplayLimit] || !value[IntRetrain])
    tb_fail($sformatf("mc_top_tx INT_STATUS %h after clearing REPLAY_LIMIT alone", value));
  check_link_interrupts(0, 0, "replay limit");
  log_check(InstRx, IntCrcErr, -1, 1, int'(env.lane[0].corrupt_hdrs[0].seq));
  log_empty(InstTx);
  finish_lanes_test(0);
endtask

// =============================================================================
// Retrain during a replay
// =============================================================================

// A corrupted flit starts a go-back-N, and a retrain begins while the replay
// is on the wire: CTRL.RETRAIN at mc_top_tx, or the loss of lane 6, which
// mc_top_rx sees at once and mc_top_tx only through the training frames
task automatic run_retrain_in_replay_b(bit by_lane);
  longint prior, start;
  bit [31:0] ctrl;
  tb_apb_req request;
  string cause;
  lanes_bring_up(by_lane);
  keep_loaded(2000, 64, BulkFirst, BulkChans, 64, 512);
  env.lane[0].word_min = 1;
  env.lane[0].corrupt_seq = int'(SeqW'(env.monitor[0].next_seq + 16));
  start = tb_cycle;
  while (env.monitor[0].replayed_flits == 0) begin
    if (tb_cycle - start > 3000) tb_fail("no replay after the corrupted flit");
    top_up(64, BulkFirst, BulkChans, 64, 512);
    cycles(1);
  end
  cycles(4 + $urandom % 16);

  prior = env.monitor[0].activations;
  cause = by_lane ? "loss of lane 6" : "CTRL.RETRAIN at mc_top_tx";
  $display("[%0d] retrain by %s after %0d replayed flits", tb_cycle, cause,
           env.monitor[0].replayed_flits);
  if (by_lane) env.lane[0].kill(6);
  else request = env.apb[InstTx].post(1, RegCtrl, 32'h3);
  start = tb_cycle;
  while (env.monitor[0].active) begin
    if (tb_cycle - start > 2000) tb_fail("forward flits did not stop");
    cycles(1);
  end
  $display("[%0d] forward flits stopped, last data flit %s, %0d replayed flits", tb_cycle,
           env.monitor[0].last_data_replayed ? "replayed" : "new", env.monitor[0].replayed_flits);
  if (!env.monitor[0].last_data_replayed) tb_fail("the replay was over before the retrain");
  wait_resume(prior, "retrain in replay");

  // One NAK only, because the receiver forgets its NAK state at the retrain
  check_link_events(1, by_lane, "retrain in replay");
  check_link_status("retrain in replay");
  check_link_interrupts(by_lane, 0, "retrain in replay");
  check_count(InstRx, EvNakTx, 1, "nak_tx");
  check_count(InstTx, EvNakRx, 1, "nak_rx");
  if (!by_lane) begin
    apb_read(InstTx, RegCtrl, ctrl);
    if (ctrl != CtrlReset) tb_fail($sformatf("CTRL reads %h after a retrain request", ctrl));
  end
  keep_loaded(3000, 64, BulkFirst, BulkChans, 64, 512);
  finish_lanes_test(0);
endtask

// =============================================================================
// Random stress
// =============================================================================

// Bit errors are paused around each retrain, so that the crc_err counted
// while they run can be held to the errors injected
longint unsigned window_errors;
longint unsigned window_counted;
longint unsigned errors_at;
longint unsigned counted_at;

task automatic pause_errors();
  bit [31:0] crc_errors;
  env.lane[0].error_interval = 0;
  cycles(QuietCycles);
  read_count(InstRx, EvCrcErr, crc_errors);
  window_errors  += env.lane[0].random_errors - errors_at;
  window_counted += crc_errors - counted_at;
endtask

task automatic resume_errors(int unsigned interval);
  bit [31:0] crc_errors;
  read_count(InstRx, EvCrcErr, crc_errors);
  errors_at  = env.lane[0].random_errors;
  counted_at = crc_errors;
  env.lane[0].error_interval = interval;
endtask

// Random packets on every channel with bit errors on the lanes, sideband
// frames hit at random, stalled and toggling consumers, and one lane lost
// and restored two phases later
task automatic test_stress();
  int unsigned phases = 5, phase_cycles = 5000;
  int unsigned interval, lane_phase, lane_num, restore_inst;
  int unsigned stalled[$];
  longint prior;

  // Link and traffic conditions of this seed
  sideband_clock_from_seed();
  env.lane[0].randomize_skew($urandom % 17);
  env.lane[0].gap_pct = $urandom % 3;
  if ($urandom % 2) env.lane[0].reverse_lanes();
  interval     = 1000 + $urandom % 1500;
  lane_phase   = 1 + $urandom % 2;
  lane_num     = $urandom % Lanes;
  restore_inst = $urandom % 2;
  lanes_bring_up(restore_inst == InstRx);
  report_sideband_clock();
  env.source[0].gap_pct = $urandom % 20;
  env.source[0].honor_ready = $urandom % 2;
  env.sink[1].ready_pct = 60 + $urandom % 41;
  for (int k = 0; k < 8; k++) env.sink[1].set_mode($urandom % 256, CR_RANDOM);
  sb_errors.frame_pct = 1 + $urandom % 3;
  $display("stress: skew of lane 0 %0d, gaps %0d %%, errors every %0d columns, %0d %% of frames hit, lane %0d lost in phase %0d, restored by inst %0d, source gaps %0d %%, tx_chan_ready %s",
           env.lane[0].skew[0], env.lane[0].gap_pct, interval, sb_errors.frame_pct, lane_num,
           lane_phase, restore_inst, env.source[0].gap_pct,
           env.source[0].honor_ready ? "honored" : "ignored");
  resume_errors(interval);

  for (int phase = 0; phase < phases; phase++) begin
    $display("[%0d] stress phase %0d", tb_cycle, phase);

    // Two stalled consumers for this phase
    foreach (stalled[k]) env.sink[1].set_mode(stalled[k], CR_READY);
    stalled.delete();
    for (int k = 0; k < 2; k++) begin
      int unsigned c = $urandom % 256;
      if (env.sink[1].chan_mode[c] != CR_READY) continue;
      env.sink[1].set_mode(c, CR_STALLED);
      stalled.push_back(c);
    end

    // Lane loss, then its repair by a retrain
    if (phase == lane_phase) begin
      pause_errors();
      $display("[%0d] stress: lane %0d lost", tb_cycle, lane_num);
      prior = env.monitor[0].activations;
      env.lane[0].kill(lane_num);
      wait_resume(prior, "stress lane loss");
      check_link_status("stress lane loss");
      resume_errors(interval);
    end
    if (phase == lane_phase + 2) begin
      pause_errors();
      $display("[%0d] stress: lane %0d restored, retrain requested at inst %0d", tb_cycle,
               lane_num, restore_inst);
      prior = env.monitor[0].activations;
      env.lane[0].restore(lane_num);
      apb_write(restore_inst, RegCtrl, 32'h3);
      wait_resume(prior, "stress lane restored");
      check_link_status("stress lane restored");
      resume_errors(interval);
    end

    // Packets for stalled consumers wait at the source, so the level is
    // kept well above them
    for (int t = 0; t < phase_cycles; t += 100) begin
      if (env.source[0].pending_count < 200) send_mixed_lengths(40, 25);
      cycles(100);
    end
  end

  // Quiet end
  pause_errors();
  sb_errors.frame_pct = 0;
  env.sink[1].all_ready();
  env.sink[1].ready_pct = 100;
  env.source[0].gap_pct = 0;
  drain(400000);
  cycles(QuietCycles);
  $display("stress: %0d bit errors while injecting, %0d crc_err in those windows, %0d flits replayed, %0d frames hit, %0d of %0d flits carried data",
           window_errors, window_counted, env.monitor[0].replayed_flits, sb_errors.frames_hit,
           env.monitor[0].data_flits + env.monitor[0].replayed_flits, env.monitor[0].flits);
  if (window_errors < 5) tb_fail("too few bit errors");
  if (window_counted > window_errors || window_counted + 2 < window_errors)
    tb_fail($sformatf("%0d crc_err for %0d bit errors", window_counted, window_errors));
  check_count(InstTx, EvCrcErr, sb_errors.frames_hit, "sideband crc_err");
  check_count(InstTx, EvNakRx, sb_seen.nak_cycles.size(), "nak_rx");
  check_count(InstRx, EvNakTx, sb_sent.nak_cycles.size(), "nak_tx");
  check_count(InstTx, EvReplayLimit, 0, "replay_limit");
  check_count(InstRx, EvMarkerErr, 0, "marker_err");
  check_link_events(2, 1, "stress");
  check_link_status("stress end");
  finish_lanes_test(0);
endtask

// Lengths of 1 to 1,024 bytes, mostly short, on every channel
function automatic void send_mixed_lengths(int unsigned count, int unsigned latency_pct);
  for (int k = 0; k < count; k++) begin
    int unsigned pick = $urandom % 100;
    int unsigned len = pick < 40 ? 1 + $urandom % 64 : pick < 80 ? 65 + $urandom % 192 :
                       257 + $urandom % 768;
    env.source[0].push(tb_packet::make(8'($urandom), ($urandom % 100) < latency_pct, len));
  end
endfunction

// =============================================================================
// Retrain on the transmitter's trailing exchange words
// =============================================================================

// Rounds of mc_top_rx as its sideband frames show them. A round starts with
// its first training frame after any other frame, and its first exchange
// frame must follow a training word of mc_top_tx on the lanes since then. A
// frame is complete at the pins of mc_top_tx up to three frame times after
// the cycle whose message it carries, so the round is taken to start 64
// cycles before its first training frame. Kind -1 is a normal frame.
localparam longint FrameLag = 64;

tb_sb_assembler round_frames = new();
longint         rx_round_start;
longint         rx_peer_train_at = -1;
int             rx_frame_kind = -1;
int             rx_lane_kind = -1;
bit             rx_exchange_sent;
int unsigned    rx_exchange_rounds;

function automatic void round_frame(bit [63:0] frame);
  int kind = frame[3:0] == SbTrain ? int'(frame[5:4]) : -1;
  if (kind == 0 && rx_frame_kind != 0) begin
    rx_round_start   = tb_cycle - FrameLag;
    rx_exchange_sent = 0;
  end
  if (kind == 1 && !rx_exchange_sent) begin
    rx_exchange_sent = 1;
    rx_exchange_rounds++;
    if (rx_peer_train_at < rx_round_start)
      tb_fail($sformatf("mc_top_rx sends exchange frames in a round that started by cycle %0d, and the last training word of mc_top_tx reached it at cycle %0d",
                        rx_round_start, rx_peer_train_at));
  end
  rx_frame_kind = kind;
endfunction

task automatic watch_round_frames();
  forever begin
    bit [63:0] frame;
    @(sb_rx_clk);
    if (sb_rx_clk !== 1'bx &&
        round_frames.edge_in(sb_rx_clk, sb_rx_sync === 1'b1, sb_wire_data, frame))
      round_frame(frame);
  end
endtask

task automatic watch_round_lanes();
  forever begin
    cycles(1);
    for (int n = 0; n < Lanes; n++)
      if (phy_rx_valid[n] && tb_word_kind(phy_rx_data[n*LaneW+:LaneW]) == 0)
        rx_peer_train_at = tb_cycle;
    if (phy_rx_valid != '0) rx_lane_kind = tb_column_kind(phy_rx_data, phy_rx_valid);
  end
endtask

// Cycles from the first forward flit after a retrain to CTRL.RETRAIN at
// mc_top_rx, once it is active as well
localparam int unsigned TrailingOffsets[6] = '{0, 12, 24, 36, 48, 60};

// Every exchange word on the lanes carries seen set, which mc_top_rx must
// ignore. mc_top_rx retrains while the last exchange words of mc_top_tx are
// still on its lanes, and must wait in Discover for a training word of the
// new round. Each request is one retrain and one resume at each top.
task automatic test_retrain_seen_exchange();
  longint prior, tx_active_at, start;
  int unsigned trailing = 0;
  int unsigned retrains = $size(TrailingOffsets) + 1;
  bit [31:0] status;
  env.lane[0].seen_in_exchange = 1;
  fork
    watch_round_frames();
    watch_round_lanes();
  join_none
  lanes_bring_up(1);

  // An ordinary retrain opens the first window
  prior = env.monitor[0].activations;
  send_random(20, 0, 32, 1, 1024, 10);
  apb_write(InstRx, RegCtrl, 32'h3);
  foreach (TrailingOffsets[round]) begin
    start = tb_cycle;
    while (env.monitor[0].activations <= prior) begin
      if (tb_cycle - start > RelinkLimit) tb_fail($sformatf("round %0d: no forward flits", round));
      cycles(1);
    end
    tx_active_at = tb_cycle;
    do begin
      if (tb_cycle - start > RelinkLimit)
        tb_fail($sformatf("round %0d: mc_top_rx not active", round));
      apb_read(InstRx, RegStatus, status);
    end while (status[2:0] != StateActive);
    $display("[%0d] round %0d: mc_top_rx active %0d cycles after the first forward flit", tb_cycle,
             round, tb_cycle - tx_active_at);
    send_random(20, 0, 32, 1, 1024, 10);
    while (tb_cycle < tx_active_at + TrailingOffsets[round]) cycles(1);
    prior = env.monitor[0].activations;
    $display("[%0d] round %0d: CTRL.RETRAIN at mc_top_rx, %0d cycles after the first forward flit",
             tb_cycle, round, tb_cycle - tx_active_at);
    apb_write(InstRx, RegCtrl, 32'h3);
    if (rx_lane_kind == 1) begin
      trailing++;
      $display("[%0d] round %0d: exchange words of mc_top_tx on the lanes at the request", tb_cycle,
               round);
    end
  end
  wait_resume(prior, "last retrain");

  // Traffic after the last resume
  send_random(100, 0, 64, 1, 1024, 10);
  drain(400000);
  cycles(QuietCycles);
  $display("seen set in %0d exchange words, %0d of %0d requests with exchange words on the lanes, exchange frames in %0d rounds",
           env.lane[0].seen_words, trailing, $size(TrailingOffsets), rx_exchange_rounds);
  if (env.lane[0].seen_words == 0) tb_fail("no exchange word carried seen");
  if (trailing == 0) tb_fail("no request came with exchange words of mc_top_tx on the lanes");
  if (rx_exchange_rounds < retrains + 1)
    tb_fail($sformatf("mc_top_rx sent exchange frames in %0d rounds, expected at least %0d",
                      rx_exchange_rounds, retrains + 1));
  if (env.monitor[0].activations != retrains + 1 || env.monitor[0].epoch != 1)
    tb_fail($sformatf("%0d activations in %0d epochs, expected %0d in one",
                      env.monitor[0].activations, env.monitor[0].epoch, retrains + 1));
  check_link_events(retrains, 0, "retrains on trailing exchange words");
  check_link_status("retrains on trailing exchange words");
  finish_lanes_test(0);
endtask
