// =============================================================================
// tb_tests_stats.svh : statistics, error log and reset access tests
// =============================================================================

// =============================================================================
// Registers and fields
// =============================================================================

localparam bit [11:0] NakTimerAddr     = 12'h024;
localparam bit [11:0] TrainTimeoutAddr = 12'h02C;
localparam bit [11:0] ErrInfoAddr      = 12'h094;
localparam bit [11:0] CountHiAddr      = 12'h098;
localparam bit [11:0] StatSelAddr      = 12'h0C0;
localparam bit [11:0] StatLoAddr       = 12'h0C4;
localparam bit [11:0] StatHiAddr       = 12'h0C8;
localparam bit [11:0] StatClearAddr    = 12'h0CC;

localparam int unsigned LinkCounters  = 18;
localparam int unsigned StatCounterN  = 5;
localparam bit [31:0]   IntAll        = 32'h0000_07FF;
localparam longint      ClockPs       = 3000;

// Interrupt sources and ERR_LOG kinds
localparam int unsigned IntCrcErr       = 0;
localparam int unsigned IntMarkerErr    = 3;
localparam int unsigned IntTkeepErr     = 4;
localparam int unsigned IntTrainTimeout = 5;
localparam int unsigned IntLinkUp       = 6;
localparam int unsigned IntLinkDown     = 7;
localparam int unsigned IntDegrade      = 9;

// Link counters of the logged errors, in KIND order
localparam int unsigned LoggedCounters[6] = '{3, 4, 10, 11, 12, 13};

// =============================================================================
// Port taps
// =============================================================================

// Beats of the cycle that ends at a rising edge, taken at that edge before any
// input changes. The cycle gets the number that tb_cycle has after the edge,
// which is how the APB driver numbers the transfers it completes.
tb_stat_model     stat_model = new();
longint unsigned  stat_errors_seen[2];
longint unsigned  stat_flits_seen[2];
longint unsigned  stat_replayed_seen[2];
int               stat_last_seq[2] = '{-1, -1};
longint unsigned  stat_go_backs[2];
longint unsigned  stat_hit_naks[2];

always @(posedge clk) begin
  longint cycle;
  cycle = ($time + ClockPs / 2) / ClockPs;
  for (int i = 0; i < 2; i++) begin
    if (s_tvalid[i] === 1'b1 && s_tready[i] === 1'b1)
      stat_model.input_beat(i, cycle, s_tdest[i], s_tkeep[i], s_tlast[i]);
    if (m_tvalid[i] === 1'b1 && m_tready[i] === 1'b1)
      stat_model.output_beat(i, cycle, m_tdest[i], m_tkeep[i], m_tlast[i], m_tuser[i][1]);
  end
end

// The rising edge steps the monitor and then the lane model on one column, so
// the falling edge sees the flit decoded from it and whether that column was
// hit. A column is a whole flit at x8, where stats_compare runs.
always @(negedge clk) begin
  for (int d = 0; d < 2; d++) begin
    tb_wire_monitor mon;
    bit decoded, hit;
    int unsigned ahead;
    mon     = env.monitor[d];
    decoded = mon.flits != stat_flits_seen[d];
    hit     = env.lane[d].random_errors != stat_errors_seen[d];
    if (decoded && mon.slot_hdr.ftype inside {FT_DATA, FT_DATA_NAK}) begin
      // A replayed flit at or behind the last data flit starts a go-back
      if (mon.replayed_flits != stat_replayed_seen[d] && stat_last_seq[d] >= 0) begin
        ahead = (int'(mon.slot_hdr.seq) - stat_last_seq[d] + 1024) % 1024;
        if (ahead == 0 || ahead >= 512) stat_go_backs[d]++;
      end
      stat_last_seq[d] = mon.slot_hdr.seq;
    end
    if (decoded && hit && mon.slot_hdr.ftype[FtNakBit]) stat_hit_naks[d]++;
    stat_flits_seen[d]    = mon.flits;
    stat_replayed_seen[d] = mon.replayed_flits;
    stat_errors_seen[d]   = env.lane[d].random_errors;
  end
end

// =============================================================================
// Register access
// =============================================================================

function automatic bit [11:0] stat_count_addr(int unsigned index);
  return index < 16 ? RegCount + 12'(4 * index) : 12'h0A0 + 12'(4 * (index - 16));
endfunction

// A link counter as one value: the low word, then COUNT_HI for a traffic
// counter, which the low word's read loaded
task automatic stat_read_link(int unsigned inst, int unsigned index, output longint unsigned value);
  bit [31:0] low, high;
  apb_read(inst, stat_count_addr(index), low);
  apb_read(inst, CountHiAddr, high);
  if (!(index inside {0, 1, 2, 16}) && high != 0)
    tb_fail($sformatf("inst %0d COUNT_HI reads %h after 32-bit counter %0d", inst, high, index));
  if (high[31:16] != 0) tb_fail($sformatf("inst %0d COUNT_HI %h beyond bit 15", inst, high));
  value = {high[15:0], low};
endtask

// One channel counter through STAT_SEL, STAT_LO and STAT_HI. The cycle in
// which STAT_LO completed is returned with it.
task automatic stat_read_channel(int unsigned inst, int unsigned chan, int unsigned counter,
                                 bit clear_on_read, output longint unsigned value,
                                 output longint done_cycle);
  tb_apb_req sel, low, high;
  sel  = env.apb[inst].post(1, StatSelAddr, {15'd0, clear_on_read, 5'd0, 3'(counter), 8'(chan)});
  low  = env.apb[inst].post(0, StatLoAddr);
  high = env.apb[inst].post(0, StatHiAddr);
  apb_wait(high);
  if (sel.err || low.err || high.err)
    tb_fail($sformatf("inst %0d chan %0d counter %0d: PSLVERR %0d %0d %0d", inst, chan, counter,
                      sel.err, low.err, high.err));
  if (low.end_cycle - low.start_cycle < 5 || low.end_cycle - low.start_cycle > 6)
    tb_fail($sformatf("inst %0d STAT_LO read took %0d cycles, three or four wait states expected",
                      inst, low.end_cycle - low.start_cycle));
  value      = {high.rdata, low.rdata};
  done_cycle = low.end_cycle;
endtask

// A read compared with the beats of cycle P-6 and earlier, P being the cycle
// STAT_LO completed in
task automatic stat_check_channel(int unsigned inst, int unsigned chan, int unsigned counter,
                                  bit clear_on_read);
  longint unsigned value, expected;
  longint done_cycle;
  stat_read_channel(inst, chan, counter, clear_on_read, value, done_cycle);
  expected = stat_model.expected(inst, counter, chan, done_cycle - 6);
  if (value != expected)
    tb_fail($sformatf("inst %0d chan %0d counter %0d read in cycle %0d: %0d, model %0d", inst,
                      chan, counter, done_cycle, value, expected));
  if (clear_on_read) stat_model.clear(inst, counter, chan, done_cycle - 6);
endtask

// STAT_CLEAR of one channel or of all, effective for beats of cycle A-2 and
// earlier, A being the access cycle
task automatic stat_clear(int unsigned inst, int chan);
  tb_apb_req r;
  r = env.apb[inst].post(1, StatClearAddr, chan < 0 ? 32'h100 : 32'(chan));
  apb_wait(r);
  if (r.err) tb_fail($sformatf("inst %0d STAT_CLEAR answered PSLVERR", inst));
  if (chan < 0) for (int c = 0; c < 256; c++) stat_model.clear_channel(inst, c, r.end_cycle - 2);
  else stat_model.clear_channel(inst, chan, r.end_cycle - 2);
endtask

// COUNTER 5 to 7 answer PSLVERR and zero without wait states
task automatic stat_check_bad_counter(int unsigned inst, int unsigned counter);
  tb_apb_req sel, low;
  sel = env.apb[inst].post(1, StatSelAddr, {21'd0, 3'(counter), 8'd1});
  low = env.apb[inst].post(0, StatLoAddr);
  apb_wait(low);
  if (sel.err || !low.err || low.rdata != 0 || low.end_cycle - low.start_cycle != 2)
    tb_fail($sformatf("inst %0d STAT_LO of COUNTER %0d: err %0d data %h in %0d cycles", inst,
                      counter, low.err, low.rdata, low.end_cycle - low.start_cycle));
endtask

// Random reads, clear-on-read reads and clears while traffic runs
bit stat_reader_stop;
bit stat_reader_done;
longint unsigned stat_reads_checked;

task automatic stat_reader(int unsigned first_chan, int unsigned chans);
  int unsigned round = 0;
  stat_reader_done = 0;
  while (!stat_reader_stop) begin
    int unsigned inst = $urandom % 2;
    int unsigned chan = first_chan + $urandom % chans;
    round++;
    if (round % 40 == 0) stat_clear(inst, round % 400 == 0 ? -1 : int'(chan));
    else begin
      stat_check_channel(inst, chan, $urandom % StatCounterN, ($urandom % 4) == 0);
      stat_reads_checked++;
    end
    cycles($urandom % 40);
  end
  stat_reader_done = 1;
endtask

// Every counter of every channel on both instances, checked against the beats
// and against the link model's packet counts
task automatic stat_check_instance(int unsigned inst);
  for (int c = 0; c < 256; c++)
    for (int k = 0; k < StatCounterN; k++) begin
      stat_check_channel(inst, c, k, 0);
      stat_reads_checked++;
    end
endtask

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

typedef struct {
  longint unsigned low;
  longint unsigned high;
  string           reason;
} stat_bound_t;

task automatic stat_check_link(int unsigned inst, int unsigned index, stat_bound_t bound);
  longint unsigned value;
  stat_read_link(inst, index, value);
  $display("inst %0d COUNT[%0d] %0d, expected %0d to %0d%s", inst, index, value, bound.low,
           bound.high, bound.reason == "" ? "" : {" (", bound.reason, ")"});
  if (value < bound.low || value > bound.high)
    tb_fail($sformatf("inst %0d COUNT[%0d] %0d outside %0d to %0d", inst, index, value, bound.low,
                      bound.high));
endtask

function automatic stat_bound_t stat_exact(longint unsigned value);
  stat_bound_t b;
  b.low  = value;
  b.high = value;
  return b;
endfunction

function automatic stat_bound_t stat_range(longint unsigned low, longint unsigned high,
                                           string reason);
  stat_bound_t b;
  b.low    = low;
  b.high   = high;
  b.reason = reason;
  return b;
endfunction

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
    expect_count[i][0]  = stat_exact(tx_mon.flits);
    expect_count[i][1]  = stat_exact(tx_mon.data_flits + tx_mon.replayed_flits);
    expect_count[i][2]  = i == 1 ? stat_exact(rx_mon.flits) :
        stat_range(rx_mon.flits > 400 ? rx_mon.flits - 400 : 0, rx_mon.flits,
                   "B flits on the wire when A stopped are dropped");
    expect_count[i][3]  = stat_exact(env.lane[peer].random_errors);
    expect_count[i][4]  = stat_range(0, SeqErrPerBadFlit * (env.lane[peer].random_errors +
                                                            stat_hit_naks[i]),
                                     "gaps behind a bad flit depend on pipeline timing");
    expect_count[i][5]  = stat_exact(tx_mon.nak_flits);
    expect_count[i][6]  = stat_exact(rx_mon.nak_flits - stat_hit_naks[peer]);
    expect_count[i][7]  = stat_exact(stat_go_backs[i]);
    expect_count[i][8]  = stat_exact(0);
    expect_count[i][9]  = stat_exact(i == 1);
    expect_count[i][10] = stat_exact(0);
    expect_count[i][11] = stat_exact(0);
    expect_count[i][12] = stat_exact(0);
    expect_count[i][13] = stat_exact(0);
    expect_count[i][14] = stat_exact(1);
    expect_count[i][15] = stat_exact(1);
    expect_count[i][16] = stat_exact(rx_mon.data_flits);
    expect_count[i][17] = stat_exact(0);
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
    apb_read(i, ErrInfoAddr, value);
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
  apb_read(inst, ErrInfoAddr, info);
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
  apb_read(inst, ErrInfoAddr, info);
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
  apb_write(0, RegReplayLimit, 8);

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
  apb_write(1, TrainTimeoutAddr, 3000);
  prior = env.monitor[0].activations;
  apb_write(0, RegCtrl, 0);
  start = tb_cycle;
  do begin
    if (tb_cycle - start > 30000) tb_fail("B did not time out twice with A held down");
    cycles(200);
    read_count(1, 13, value);
  end while (value < stat_log_base[1][5] + 2);
  apb_write(1, TrainTimeoutAddr, 65536);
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

// Both instances reset together, and reads of two registers are queued so that
// the first has its setup phase in the first cycle after rst_n rises
task automatic stat_reset_and_read(bit [11:0] first_addr, bit [31:0] first_value,
                                   bit [11:0] second_addr, bit [31:0] second_value);
  tb_apb_req first[2], second[2];
  for (int i = 0; i < 2; i++) begin
    env.rst_n[i] = 0;
    env.lane[i].restart_lock(tb_cycle);
    env.monitor[i].expect_init = 1;
  end
  cycles(20);
  for (int i = 0; i < 2; i++) begin
    env.rst_n[i] = 1;
    first[i]  = env.apb[i].post(0, first_addr);
    second[i] = env.apb[i].post(0, second_addr);
  end
  cycles(1);
  for (int i = 0; i < 2; i++)
    if (!env.apb[i].psel || env.apb[i].penable || !rst_n[i])
      tb_fail($sformatf("inst %0d: read not in its setup phase in the first cycle after reset", i));
  for (int i = 0; i < 2; i++) begin
    apb_wait(second[i]);
    $display("inst %0d: read of %h after reset returned %h in %0d cycles", i, first_addr,
             first[i].rdata, first[i].end_cycle - first[i].start_cycle);
    if (first[i].err || first[i].rdata != first_value)
      tb_fail($sformatf("inst %0d: first read of %h after reset returned %h err %0d, expected %h", i,
                        first_addr, first[i].rdata, first[i].err, first_value));
    if (second[i].err || second[i].rdata != second_value)
      tb_fail($sformatf("inst %0d: read of %h after reset returned %h err %0d, expected %h", i,
                        second_addr, second[i].rdata, second[i].err, second_value));
  end
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

task automatic test_reg_after_reset();
  bring_up();
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegReplayTimer, 32'h1234);
    apb_write(i, NakTimerAddr, 32'h0321);
  end
  stat_reset_and_read(RegId, IdValue, RegReplayTimer, 32'd640);
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegReplayTimer, 32'h1234);
    apb_write(i, NakTimerAddr, 32'h0321);
  end
  stat_reset_and_read(RegReplayTimer, 32'd640, RegVersion, VersionValue);
  for (int i = 0; i < 2; i++) begin
    apb_write(i, NakTimerAddr, 32'h0321);
    apb_write(i, RegCtrl, 32'h0);
  end
  stat_reset_and_read(NakTimerAddr, 32'd512, RegCtrl, 32'h1);
  send_random(0, 40, 0, 16, 1, 600, 20);
  send_random(1, 40, 0, 16, 1, 600, 20);
  finish_test();
endtask
