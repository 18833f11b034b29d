// =============================================================================
// tb_tests_stats.svh : statistics, error log and reset access tests
// =============================================================================

`include "tb_stat_access.svh"

// Every channel counter of an instance of build A
function automatic bit stat_has_channel_counter(int unsigned inst, int unsigned counter);
  return counter < StatCounterN;
endfunction

// Both instances, then the port record against the link model's packet counts
task automatic stat_check_all_channels();
  fork
    stat_check_instance(0);
    stat_check_instance(1);
  join
  for (int i = 0; i < 2; i++)
    for (int c = 0; c < 256; c++) begin
      longint unsigned model_count[StatCounterN];
      model_count[0] = env.model.tx_packets[i][c];
      model_count[1] = env.model.tx_bytes[i][c];
      model_count[2] = env.model.rx_packets[1-i][c];
      model_count[3] = env.model.rx_bytes[1-i][c];
      model_count[4] = env.model.rx_aborts[1-i][c];
      for (int k = 0; k < StatCounterN; k++)
        if (stat_model.total(i, k, c) != model_count[k])
          tb_fail($sformatf("inst %0d chan %0d counter %0d: %0d at the ports, link model %0d", i, c,
                            k, stat_model.total(i, k, c), model_count[k]));
    end
endtask

// =============================================================================
// Link counters
// =============================================================================

// A bad flit, or a lost NAK, stops acceptance for at most the NAK timer (512
// cycles, when the first resent flit is hit again or the NAK is lost) plus the
// corrupted-flit stall (224 cycles), and at x8 every cycle of it carries one
// flit
localparam longint unsigned SeqErrPerBadFlit = 768;

// Expected link counters of both instances after A, then B, left the active
// state through LINK_EN with no traffic or error pending. A's flits all reach
// B before B sees training, while B's flits still on the wire when A stopped
// are dropped at A.
task automatic stat_check_link_counters();
  stat_bound_t expect_count[2][LinkCounters];
  for (int i = 0; i < 2; i++) begin
    int unsigned peer = 1 - i;
    tb_wire_monitor tx_mon = env.monitor[i];
    tb_wire_monitor rx_mon = env.monitor[peer];
    expect_count[i][EvFlitTx]       = stat_exact(tx_mon.flits);
    expect_count[i][EvDataTx]       = stat_exact(tx_mon.data_flits + tx_mon.replayed_flits);
    expect_count[i][EvFlitRx]       = i == 1 ? stat_exact(rx_mon.flits) :
        stat_range(rx_mon.flits > 400 ? rx_mon.flits - 400 : 0, rx_mon.flits,
                   "B flits on the wire when A stopped are dropped");
    expect_count[i][EvCrcErr]       = stat_exact(env.lane[peer].random_errors);
    expect_count[i][EvSeqErr]       = stat_range(
        0, SeqErrPerBadFlit * (env.lane[peer].random_errors + stat_hit_naks[i]),
        "gaps behind a bad flit depend on pipeline timing");
    expect_count[i][EvNakTx]        = stat_exact(tx_mon.nak_flits);
    expect_count[i][EvNakRx]        = stat_exact(rx_mon.nak_flits - stat_hit_naks[peer]);
    expect_count[i][EvReplay]       = stat_exact(stat_go_backs[i]);
    expect_count[i][EvReplayLimit]  = stat_exact(0);
    expect_count[i][EvRetrain]      = stat_exact(i == 1);
    expect_count[i][EvRecDrop]      = stat_exact(0);
    expect_count[i][EvMarkerErr]    = stat_exact(0);
    expect_count[i][EvTkeepErr]     = stat_exact(0);
    expect_count[i][EvTrainTimeout] = stat_exact(0);
    expect_count[i][EvLinkUp]       = stat_exact(1);
    expect_count[i][EvLinkDown]     = stat_exact(1);
    expect_count[i][EvDataRx]       = stat_exact(rx_mon.data_flits);
    expect_count[i][EvDegrade]      = stat_exact(0);
  end
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < LinkCounters; k++) stat_check_link(i, k, expect_count[i][k]);
endtask

// A leaves the active state, then B once it has retrained
task automatic stat_stop_link();
  int unsigned state, tx_width, rx_width;
  longint start = tb_cycle;
  apb_write(0, RegCtrl, 0);
  do begin
    if (tb_cycle - start > 5000) tb_fail("B still active after A left the link");
    read_status(1, state, tx_width, rx_width);
  end while (state == StateActive);
  cycles(400);
  apb_write(1, RegCtrl, 0);
  cycles(400);
  if (env.monitor[0].active || env.monitor[1].active) tb_fail("flits still flow with LINK_EN low");
endtask

task automatic stat_restart_link();
  longint prior[2];
  for (int d = 0; d < 2; d++) prior[d] = env.monitor[d].activations;
  for (int i = 0; i < 2; i++) apb_write(i, RegCtrl, 1);
  for (int d = 0; d < 2; d++) wait_relink(d, prior[d], 200000);
endtask

// =============================================================================
// stats_compare
// =============================================================================

task automatic test_stats_compare();
  // Mean error interval of 1,000, 1,500 or 500 columns, from the seed
  int unsigned error_interval = 500 * (1 + (seed + 1) % 3);
  for (int d = 0; d < 2; d++) begin
    env.lane[d].randomize_skew(12);
    env.lane[d].gap_pct = 1;
  end
  env.lane[0].reverse_lanes();
  bring_up();

  // Backpressure of every kind, bit errors both ways
  env.source[0].gap_pct = 5;
  env.source[1].gap_pct = 10;
  env.source[1].honor_ready = 0;
  for (int i = 0; i < 2; i++) begin
    env.sink[i].ready_pct = 75;
    for (int c = 0; c < 4; c++) env.sink[i].set_mode(40 + 50 * c, CR_RANDOM);
    env.sink[i].set_mode(7, CR_STALLED);
    env.sink[i].set_mode(200, CR_STALLED);
    env.lane[i].error_interval = error_interval;
  end
  send_random(0, 700, 0, 256, 1, 1024, 20);
  send_random(1, 700, 0, 256, 1, 1024, 20);
  send_random(0, 100, 7, 1, 1, 64, 0);
  send_random(1, 100, 200, 1, 1, 64, 0);

  // Reads, clear-on-read reads and clears meet traffic and flushes
  stat_reader_stop = 0;
  fork
    stat_reader(0, 256);
  join_none
  cycles(12000);
  for (int i = 0; i < 2; i++) env.sink[i].all_ready();
  cycles(4000);
  for (int d = 0; d < 2; d++) env.lane[d].error_interval = 0;
  drain(400000);
  stat_reader_stop = 1;
  while (!stat_reader_done) cycles(1);
  $display("[%0d] %0d reads during traffic; bit errors A to B %0d, B to A %0d", tb_cycle,
           stat_reads_checked, env.lane[0].random_errors, env.lane[1].random_errors);
  if (env.lane[0].random_errors < 5 || env.lane[1].random_errors < 5)
    tb_fail("too few bit errors applied");
  if (env.monitor[0].early_flits != 0 || env.monitor[1].early_flits != 0)
    tb_fail("the link resumed during the run");

  // Quiet link at x8 both ways, then both sides stopped
  cycles(2000);
  for (int i = 0; i < 2; i++) check_widths(i, WidthX8, WidthX8);
  stat_stop_link();
  stat_check_link_counters();

  // Every channel counter, with no beat in flight
  stat_check_all_channels();
  for (int i = 0; i < 2; i++) for (int k = 5; k < 8; k++) stat_check_bad_counter(i, k);
  $display("%0d channel counter reads checked; %0d and %0d input beats, %0d and %0d output beats",
           stat_reads_checked, stat_model.beat_count(0, 0), stat_model.beat_count(1, 0),
           stat_model.beat_count(0, 1), stat_model.beat_count(1, 1));
  for (int d = 0; d < 2; d++)
    $display("dir %0d: %0d go-backs on the wire, %0d NAK flits hit", d, stat_go_backs[d],
             stat_hit_naks[d]);
  stat_restart_link();
  send_random(0, 20, 0, 256, 1, 300, 20);
  send_random(1, 20, 0, 256, 1, 300, 20);
  finish_test();
endtask

// =============================================================================
// err_log_sources
// =============================================================================

longint unsigned stat_log_base[2][6];

task automatic stat_read_logged(int unsigned inst, output longint unsigned counts[6]);
  for (int k = 0; k < 6; k++) stat_read_link(inst, LoggedCounters[k], counts[k]);
endtask

// Clears log and status on both instances, enables one source on inst and
// takes the logged counters as the phase's base
task automatic stat_log_arm(int unsigned inst, int unsigned source);
  bit [31:0] value;
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegIntEnable, i == inst ? 32'h1 << source : 32'h0);
    apb_write(i, RegErrLog, 32'h0);
    apb_write(i, RegIntStatus, IntAll);
    stat_read_logged(i, stat_log_base[i]);
    apb_read(i, RegErrLog, value);
    if (value != 0) tb_fail($sformatf("inst %0d ERR_LOG %h after a clear on a quiet link", i, value));
    apb_read(i, RegErrInfo, value);
    if (value != 0) tb_fail($sformatf("inst %0d ERR_INFO %h after ERR_LOG was cleared", i, value));
  end
  cycles(2);
  if (irq[inst]) tb_fail($sformatf("inst %0d irq high with INT_STATUS cleared", inst));
endtask

// Logged errors since the arm, of each KIND
task automatic stat_logged_since(int unsigned inst, output longint unsigned delta[6],
                                 output longint unsigned sum);
  longint unsigned now[6];
  stat_read_logged(inst, now);
  sum = 0;
  for (int k = 0; k < 6; k++) begin
    delta[k] = now[k] - stat_log_base[inst][k];
    sum += delta[k];
  end
  $display("inst %0d logged errors since the arm: crc %0d seq %0d rec_drop %0d marker %0d tkeep %0d timeout %0d",
           inst, delta[0], delta[1], delta[2], delta[3], delta[4], delta[5]);
endtask

// ERR_LOG holds KIND with MORE counting every later logged error, ERR_INFO
// the fields that KIND defines
task automatic stat_log_check(int unsigned inst, int unsigned kind, int channel, int seq);
  bit [31:0] log_value, info;
  longint unsigned delta[6], sum, more;
  stat_logged_since(inst, delta, sum);
  apb_read(inst, RegErrLog, log_value);
  apb_read(inst, RegErrInfo, info);
  $display("inst %0d ERR_LOG %h ERR_INFO %h", inst, log_value, info);
  if (delta[kind] == 0) tb_fail($sformatf("inst %0d: no error of KIND %0d counted", inst, kind));
  more = sum - 1 > 16'hFFFF ? 16'hFFFF : sum - 1;
  if (!log_value[31] || log_value[26:24] != kind || log_value[15:0] != more)
    tb_fail($sformatf("inst %0d ERR_LOG %h, expected VALID, KIND %0d and MORE %0d", inst,
                      log_value, kind, more));
  if (info[8] != (channel >= 0) || (channel >= 0 && info[7:0] != channel))
    tb_fail($sformatf("inst %0d ERR_INFO %h, expected CHANNEL %0d", inst, info, channel));
  if (info[31] != (seq >= 0) || (seq >= 0 && info[25:16] != seq))
    tb_fail($sformatf("inst %0d ERR_INFO %h, expected SEQ %0d", inst, info, seq));
endtask

task automatic stat_log_empty(int unsigned inst);
  bit [31:0] log_value, info;
  longint unsigned delta[6], sum;
  stat_logged_since(inst, delta, sum);
  apb_read(inst, RegErrLog, log_value);
  apb_read(inst, RegErrInfo, info);
  if (sum != 0 || log_value != 0 || info != 0)
    tb_fail($sformatf("inst %0d: %0d logged errors, ERR_LOG %h, ERR_INFO %h, where none is expected",
                      inst, sum, log_value, info));
endtask

// The enabled source drives irq, a disabled one never does, and its
// write-one-to-clear drops it
task automatic stat_irq_check(int unsigned inst, int unsigned source);
  bit [31:0] status;
  apb_read(inst, RegIntStatus, status);
  $display("inst %0d INT_STATUS %h", inst, status);
  if (!status[source]) tb_fail($sformatf("inst %0d INT_STATUS %h without source %0d", inst, status,
                                         source));
  cycles(2);
  if (!irq[inst]) tb_fail($sformatf("inst %0d irq low with source %0d set and enabled", inst, source));
  apb_write(inst, RegIntEnable, IntAll & ~(32'h1 << source));
  cycles(2);
  if (irq[inst] != ((status & IntAll & ~(32'h1 << source)) != 0))
    tb_fail($sformatf("inst %0d irq %0d with INT_STATUS %h and source %0d disabled", inst,
                      irq[inst], status, source));
  apb_write(inst, RegIntEnable, 32'h1 << source);
  cycles(2);
  if (!irq[inst]) tb_fail($sformatf("inst %0d irq low after source %0d was enabled again", inst, source));
  apb_write(inst, RegIntStatus, 32'h1 << source);
  cycles(2);
  if (irq[inst]) tb_fail($sformatf("inst %0d irq high after source %0d was cleared", inst, source));
  apb_read(inst, RegIntStatus, status);
  if (status[source]) tb_fail($sformatf("inst %0d INT_STATUS %h after the W1C", inst, status));
endtask

// A packet whose beats carry the given TKEEP values. The source is held, and
// each beat is driven onto the port at a falling edge as well as into the
// source, so that the source's handshake at the next rising edge matches what
// the instance saw.
task automatic stat_malformed_packet(bit [7:0] chan, int unsigned len, bit [63:0] keeps[$]);
  tb_axis_source src = env.source[0];
  tb_packet p = tb_packet::make(chan, 1'b0, len);
  p.dir = 0;
  src.hold = 1;
  while (!src.idle()) cycles(1);
  src.current = p;
  src.beat_index = 0;
  src.first_presented = 0;
  foreach (keeps[k]) begin
    src.fill_beat();
    src.tkeep   = keeps[k];
    src.tvalid  = 1;
    s_tvalid[0] = 1'b1;
    s_tdata[0]  = src.tdata;
    s_tkeep[0]  = src.tkeep;
    s_tlast[0]  = src.tlast;
    s_tdest[0]  = src.tdest;
    s_tuser[0]  = src.tuser;
    while (src.tvalid) cycles(1);
  end
  if (src.current != null) tb_fail("malformed packet not closed");
  src.hold = 0;
endtask

task automatic test_err_log_sources();
  bit [SeqW-1:0] target;
  int unsigned lane3_rx, hits_before;
  longint prior, start;
  bit [31:0] value;
  longint unsigned count_value;
  env.lane[0].randomize_skew(8);
  env.lane[0].reverse_lanes();
  bring_up();

  // CRC errors on idle flits, E is the next sequence to be sent
  $display("[%0d] phase: CRC errors on idle flits", tb_cycle);
  stat_log_arm(1, IntCrcErr);
  for (int k = 0; k < 3; k++) begin
    env.lane[0].corrupt_idle_count = 1;
    cycles(400);
  end
  cycles(600);
  stat_log_check(1, IntCrcErr, -1, int'(env.monitor[0].next_seq));
  stat_irq_check(1, IntCrcErr);
  stat_log_empty(0);

  // CRC error on data flit S, logged ahead of the gaps behind it
  $display("[%0d] phase: CRC error on a data flit", tb_cycle);
  stat_log_arm(1, IntCrcErr);
  send_random(0, 60, 0, 8, 64, 600, 0);
  cycles(300);
  target = SeqW'(env.monitor[0].next_seq + 8);
  env.lane[0].corrupt_seq = int'(target);
  drain(50000);
  cycles(800);
  if (env.lane[0].corrupt_seq >= 0) tb_fail("data flit not hit");
  stat_log_check(1, IntCrcErr, -1, int'(target));
  stat_irq_check(1, IntCrcErr);
  stat_log_empty(0);

  // Two bad markers, logical lane 3 and then 5; the log keeps lane 3's
  // physical receive lane
  $display("[%0d] phase: marker errors", tb_cycle);
  stat_log_arm(1, IntMarkerErr);
  lane3_rx = env.lane[0].lane_map[env.monitor[0].tx_lane[3]];
  hits_before = env.lane[0].marker_hits;
  env.lane[0].marker_lane = 3;
  env.lane[0].corrupt_marker_count = 1;
  while (env.lane[0].marker_hits == hits_before) cycles(50);
  cycles(300);
  env.lane[0].marker_lane = 5;
  env.lane[0].corrupt_marker_count = 1;
  while (env.lane[0].marker_hits == hits_before + 1) cycles(50);
  cycles(300);
  stat_log_check(1, IntMarkerErr, int'(lane3_rx), -1);
  stat_irq_check(1, IntMarkerErr);
  stat_log_empty(0);
  if (env.monitor[0].activations != 1) tb_fail("two marker errors forced a retrain");

  // Two malformed TKEEP values at A's input on channels 21 and 22. The
  // packets keep the lengths of the interface specification.
  $display("[%0d] phase: TKEEP errors", tb_cycle);
  stat_log_arm(0, IntTkeepErr);
  stat_malformed_packet(8'd21, 30, '{64'h0000_0000_3FF0_03FF});
  stat_malformed_packet(8'd22, 74, '{64'h00FF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_03FF});
  drain(20000);
  cycles(200);
  stat_log_check(0, IntTkeepErr, 21, -1);
  stat_irq_check(0, IntTkeepErr);
  stat_log_empty(1);
  stat_check_channel(0, 21, 1, 0);
  stat_check_channel(0, 22, 1, 0);

  // Replay limit: every data flit of A to B hit until A retrains. The limit
  // is an interrupt source but not a logged error. B logs the first hit flit
  // as a CRC error. A's receiver sees no error, because the resume starts
  // each side at the other's E.
  $display("[%0d] phase: replay limit", tb_cycle);
  stat_log_arm(0, IntReplayLimit);
  apb_write(1, RegIntEnable, 32'h1 << IntCrcErr);
  apb_write(0, RegReplayLimit, 3);
  stat_read_link(0, EvReplayLimit, count_value);
  hits_before = env.lane[0].corrupt_done;
  prior = env.monitor[0].activations;
  env.lane[0].corrupt_all_data = 1;
  start = tb_cycle;
  while (env.monitor[0].active) begin
    if (tb_cycle - start > 20000) tb_fail("no retrain with every data flit hit");
    top_up(0, 40, 0, 16, 64, 600, 0);
    cycles(10);
  end
  env.lane[0].corrupt_all_data = 0;
  wait_relink(0, prior, 100000);
  drain(100000);
  cycles(1000);
  check_count(0, EvReplayLimit, 32'(count_value + 1), "replay_limit");
  stat_irq_check(0, IntReplayLimit);
  stat_log_empty(0);
  stat_log_check(1, IntCrcErr, -1, int'(env.lane[0].corrupt_hdrs[hits_before].seq));
  stat_irq_check(1, IntCrcErr);
  apb_write(0, RegReplayLimit, ReplayLimitReset);

  // Loss of lane 2 of A to B: a retrain and a degrade to x4, with no logged
  // error on either side
  $display("[%0d] phase: lane loss", tb_cycle);
  stat_log_arm(1, IntDegrade);
  send_random(0, 100, 0, 16, 64, 600, 0);
  send_random(1, 100, 0, 16, 64, 600, 0);
  cycles(1500);
  prior = env.monitor[0].activations;
  env.lane[0].kill(2);
  wait_relink(0, prior, 100000);
  drain(100000);
  cycles(500);
  check_widths(1, WidthX8, WidthX4);
  stat_irq_check(1, IntDegrade);
  apb_read(1, RegIntStatus, value);
  if ((value & ((32'h1 << IntLinkUp) | (32'h1 << IntLinkDown) | (32'h1 << IntRetrain))) !=
      ((32'h1 << IntLinkUp) | (32'h1 << IntLinkDown) | (32'h1 << IntRetrain)))
    tb_fail($sformatf("B INT_STATUS %h after a lane loss, link up, down and retrain expected", value));
  stat_log_empty(1);
  stat_log_empty(0);

  // Training time-out at B while A is held down
  $display("[%0d] phase: training time-out", tb_cycle);
  stat_log_arm(1, IntTrainTimeout);
  apb_write(1, RegTrainTimeout, 3000);
  prior = env.monitor[0].activations;
  apb_write(0, RegCtrl, 0);
  start = tb_cycle;
  do begin
    if (tb_cycle - start > 30000) tb_fail("B did not time out twice with A held down");
    cycles(200);
    read_count(1, EvTrainTimeout, value);
  end while (value < stat_log_base[1][5] + 2);
  apb_write(1, RegTrainTimeout, TrainTimeoutReset);
  apb_write(0, RegCtrl, 1);
  wait_relink(0, prior, 200000);
  cycles(500);
  stat_log_check(1, IntTrainTimeout, -1, -1);
  stat_irq_check(1, IntTrainTimeout);
  stat_log_empty(0);

  send_random(0, 40, 0, 16, 1, 600, 20);
  send_random(1, 40, 0, 16, 1, 600, 20);
  finish_test();
endtask

// =============================================================================
// reg_after_reset
// =============================================================================

// Both instances reset together, then released with reads of the same two
// registers queued on each
task automatic stat_reset_and_read(bit [11:0] first_addr, bit [31:0] first_value,
                                   bit [11:0] second_addr, bit [31:0] second_value);
  for (int i = 0; i < 2; i++) begin
    env.rst_n[i] = 0;
    env.lane[i].restart_lock(tb_cycle);
    env.monitor[i].expect_init = 1;
  end
  cycles(20);
  release_and_read('{first_addr, first_addr}, '{first_value, first_value},
                   '{second_addr, second_addr}, '{second_value, second_value});
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

task automatic test_reg_after_reset();
  bring_up();
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegReplayTimer, 32'h1234);
    apb_write(i, RegNakTimer, 32'h0321);
  end
  stat_reset_and_read(RegId, IdValue, RegReplayTimer, ReplayTimerReset);
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegReplayTimer, 32'h1234);
    apb_write(i, RegNakTimer, 32'h0321);
  end
  stat_reset_and_read(RegReplayTimer, ReplayTimerReset, RegVersion, VersionValue);
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegNakTimer, 32'h0321);
    apb_write(i, RegCtrl, 32'h0);
  end
  stat_reset_and_read(RegNakTimer, NakTimerReset, RegCtrl, CtrlReset);
  send_random(0, 40, 0, 16, 1, 600, 20);
  send_random(1, 40, 0, 16, 1, 600, 20);
  finish_test();
endtask
