// =============================================================================
// tb_tests_gaps.svh : staging quota, DRR quanta and long packets
// =============================================================================

localparam bit [11:0]   QuotaAddr       = 12'h090;
localparam bit [11:0]   QuantumAddr     = 12'h08C;
localparam int unsigned OwnStageCells   = 2;
localparam int unsigned SharedStage     = CFG_A.tx_cells - CFG_A.channels * OwnStageCells;
localparam bit [11:0]   TxShareShiftAddr = 12'h09C;
localparam int unsigned QuantumFloor    = 68;
localparam int unsigned SettlePolls     = 4;

localparam int unsigned QuotaFirst      = 40;
localparam int unsigned QuotaChans      = 4;
localparam int unsigned BackFirst       = 100;
localparam int unsigned BackChans       = 32;
localparam int unsigned ReleaseCap      = 64;

localparam int unsigned DrrChans        = 4;
localparam int unsigned DrrFirst[2]     = '{50, 70};
localparam int unsigned DrrQuota        = 120;
localparam int unsigned DrrSettle       = 1000;
localparam int unsigned DrrWindow       = 6000;
localparam real         DrrTolerance    = 0.02;

localparam int unsigned LongFirst[2]    = '{80, 90};
localparam int unsigned LongMin[4]      = '{65537, 65537, 16385, 16385};
localparam int unsigned LongMax[4]      = '{80000, 80000, 50000, 50000};

// =============================================================================
// Paired wire checks
// =============================================================================

// Acknowledges and credits are checked only while both wire directions are
// in the epochs of one handshake, so every direction must have checked some
// since the last reset
task automatic check_paired_since_reset(string when);
  for (int d = 0; d < 2; d++) begin
    tb_wire_monitor mon = env.monitor[d];
    $display("%s: wire dir %0d made %0d acknowledge and %0d credit checks since the last reset (epoch %0d, peer epoch %0d)",
             when, d, mon.ack_checks_since_reset, mon.credit_checks_since_reset, mon.epoch,
             mon.peer.epoch);
    if (mon.ack_checks_since_reset == 0 || mon.credit_checks_since_reset == 0)
      tb_fail($sformatf("%s: wire dir %0d checked %0d acknowledges and %0d credits since the last reset",
                        when, d, mon.ack_checks_since_reset, mon.credit_checks_since_reset));
  end
endtask

// =============================================================================
// Shared steps
// =============================================================================

task automatic write_chan_reg(int unsigned inst, int unsigned chan, bit [11:0] addr,
                              bit [31:0] value, bit [31:0] expected);
  bit [31:0] readback;
  apb_write(inst, RegChanSel, chan);
  apb_write(inst, addr, value);
  apb_read(inst, addr, readback);
  if (readback != expected)
    tb_fail($sformatf("inst %0d chan %0d: register %h reads %0d after a write of %0d, expected %0d",
                      inst, chan, addr, readback, value, expected));
endtask

// Port statistics of one channel against the packets the test sent on it
task automatic check_chan_stats(int unsigned dir, int unsigned chan, longint unsigned packets,
                                longint unsigned bytes);
  longint unsigned value;
  longint done_cycle;
  longint unsigned expected[StatCounterN];
  expected = '{packets, bytes, packets, bytes, 0};
  for (int k = 0; k < StatCounterN; k++) begin
    int unsigned inst = k < 2 ? dir : 1 - dir;
    stat_read_channel(inst, chan, k, 0, value, done_cycle);
    if (value != expected[k])
      defer_fail($sformatf("inst %0d chan %0d statistics counter %0d: %0d, expected %0d", inst,
                           chan, k, value, expected[k]));
  end
  $display("dir %0d chan %0d: %0d packets and %0d bytes in the port statistics of both ends", dir,
           chan, packets, bytes);
endtask

// =============================================================================
// quota_change
// =============================================================================

bit          quota_feed_stop;
bit          back_on;
tb_packet    quota_last[QuotaChans];
tb_packet    back_sent[$];
int unsigned quota_given[QuotaChans];

// One single-beat packet per channel at a time, given only while the
// channel's tx_chan_ready is high and its last beat was accepted. The source
// presents a beat one cycle after the bit it sampled, so a second beat behind
// the first could pass the quota and would then block the input.
task automatic quota_feed();
  while (!quota_feed_stop) begin
    for (int k = 0; k < QuotaChans; k++) begin
      int unsigned c = QuotaFirst + k;
      tb_packet last = quota_last[k];
      if (last != null && last.last_accept_cycle < 0) continue;
      if (!tx_chan_ready[0][c]) continue;
      quota_last[k] = tb_packet::make(8'(c), 1'b0, BeatBytes);
      env.source[0].push(quota_last[k]);
      quota_given[k]++;
    end
    cycles(1);
  end
endtask

// Random traffic both ways on other channels while back_on is set
task automatic back_feed();
  forever begin
    if (back_on)
      for (int i = 0; i < 2; i++)
        while (env.source[i].pending_count < 24) begin
          tb_packet p = tb_packet::make(8'(BackFirst + $urandom % BackChans), ($urandom % 10) == 0,
                                        1 + $urandom % 1024);
          env.source[i].push(p);
          back_sent.push_back(p);
        end
    cycles(20);
  end
endtask

task automatic back_drain();
  longint start = tb_cycle;
  back_on = 0;
  foreach (back_sent[i])
    while (back_sent[i].deliver_cycle < 0) begin
      if (tb_cycle - start > 100000) tb_fail("background traffic not delivered in 100000 cycles");
      cycles(16);
    end
  back_sent.delete();
endtask

function automatic longint quota_held(int unsigned k);
  longint accepted = quota_given[k];
  if (quota_last[k] != null && quota_last[k].last_accept_cycle < 0) accepted--;
  return longint'(OwnStageCells) * accepted - longint'(env.monitor[0].chan_records[QuotaFirst+k]);
endfunction

// Waits until no quota channel takes a beat or sends a record
task automatic quota_settle(string phase);
  longint prior[QuotaChans];
  longint start = tb_cycle;
  int unsigned flat = 0;
  while (flat < SettlePolls) begin
    bit same = 1;
    for (int k = 0; k < QuotaChans; k++) begin
      longint now = longint'(quota_given[k]) * 1000000 + env.monitor[0].chan_records[QuotaFirst+k];
      if (now != prior[k]) same = 0;
      prior[k] = now;
    end
    flat = same ? flat + 1 : 0;
    if (tb_cycle - start > 20000) tb_fail($sformatf("%s: quota channels still moving", phase));
    cycles(100);
  end
endtask

// With no credit left, a channel takes two-cell beats while its shared use
// stays within the quota and, after two beats, within the share, and while
// the shared space holds its beat and one more. An empty channel with two
// credits is ready whatever the space. The quota
// alone ends it at its own cells plus the quota, one cell short when credit
// ran out between the two records of a beat. The share is the free shared
// space shifted right by TX_SHARE_SHIFT, and once the background has
// drained only the quota channels hold shared cells. A channel below its
// quota value must be stopped by the share of the settled buffer. Where
// exactly the share stops it depends on the order in which the channels
// filled, so no single count is expected there.
task automatic quota_check(string phase, int unsigned quota[QuotaChans]);
  longint held[QuotaChans];
  longint shared = 0, share;
  bit [31:0] shift;
  back_drain();
  quota_settle(phase);
  apb_read(0, TxShareShiftAddr, shift);
  for (int k = 0; k < QuotaChans; k++) begin
    held[k] = quota_held(k);
    if (held[k] > OwnStageCells) shared += held[k] - OwnStageCells;
  end
  share = shared < SharedStage ? (longint'(SharedStage) - shared) >>> shift[3:0] : 0;
  for (int k = 0; k < QuotaChans; k++) begin
    longint unsigned sent = env.monitor[0].chan_records[QuotaFirst+k];
    longint by_quota = OwnStageCells + quota[k] - (sent + quota[k]) % 2;
    bit quota_ok = held[k] <= quota[k];
    bit share_ok = held[k] == 0 || held[k] + 2 <= share;
    bit space_ok = shared + (held[k] + 2 > OwnStageCells ? held[k] + 2 - OwnStageCells : 0) -
                   (held[k] > OwnStageCells ? held[k] - OwnStageCells : 0) + 2 <= SharedStage;
    bit credit_ok = held[k] == 0 && unused_credit(0, QuotaFirst + k) >= 2;
    $display("[%0d] %s: chan %0d holds %0d cells at A with a quota of %0d and a share of %0d, %0d records sent",
             tb_cycle, phase, QuotaFirst + k, held[k], quota[k], share, sent);
    if (held[k] > by_quota || (held[k] < by_quota && share_ok))
      defer_fail($sformatf("%s: chan %0d holds %0d staging cells, expected %0d by its quota of %0d or fewer stopped by the share of %0d",
                           phase, QuotaFirst + k, held[k], by_quota, quota[k], share));
    if (tx_chan_ready[0][QuotaFirst+k] != ((quota_ok && share_ok && space_ok) || credit_ok))
      defer_fail($sformatf("%s: chan %0d tx_chan_ready %0d with %0d cells held, quota %0d, share %0d",
                           phase, QuotaFirst + k, tx_chan_ready[0][QuotaFirst+k], held[k],
                           quota[k], share));
  end
endtask

task automatic write_quotas(int unsigned quota[QuotaChans]);
  for (int k = 0; k < QuotaChans; k++)
    write_chan_reg(0, QuotaFirst + k, QuotaAddr, quota[k], quota[k]);
endtask

// B gives the quota channels their reservation only, and their consumers
// stall, so they run out of credit and fill their staging at A up to the
// quota. The quotas are raised and lowered while other channels carry traffic.
task automatic test_quota_change();
  int unsigned first_quota[QuotaChans];
  int unsigned raised[QuotaChans];
  int unsigned lowered[QuotaChans];
  longint given_before[QuotaChans];
  longint start;

  // Quotas of the seed, even and at most 126, so that they sum within the
  // 512 shared cells
  for (int k = 0; k < QuotaChans; k++) begin
    first_quota[k] = k == 0 ? 0 : 2 * ($urandom % 32);
    raised[k]      = first_quota[k] + 2 + 2 * ($urandom % 32);
    lowered[k]     = 2 * ($urandom % (raised[k] / 2));
    $display("chan %0d: quotas %0d, %0d and %0d", QuotaFirst + k, first_quota[k], raised[k],
             lowered[k]);
  end

  // Setup
  reset_both();
  cycles(2);
  for (int k = 0; k < QuotaChans; k++) write_chan_reg(1, QuotaFirst + k, RegChanCap, 0, 0);
  wait_link_up(200000);
  cycles(600);
  model_progress();
  for (int k = 0; k < QuotaChans; k++) env.sink[1].set_mode(QuotaFirst + k, CR_STALLED);
  write_quotas(first_quota);
  fork
    back_feed();
    quota_feed();
  join_none

  // First quotas
  back_on = 1;
  cycles(3000);
  quota_check("first quotas", first_quota);

  // Raised under traffic
  back_on = 1;
  cycles(500);
  write_quotas(raised);
  cycles(2500);
  quota_check("raised quotas", raised);

  // Lowered under traffic, below the cells held
  back_on = 1;
  cycles(500);
  foreach (given_before[k]) given_before[k] = quota_given[k];
  write_quotas(lowered);
  start = tb_cycle;
  while (tb_cycle - start < 1500) begin
    for (int k = 0; k < QuotaChans; k++)
      if (tx_chan_ready[0][QuotaFirst+k] || quota_given[k] != given_before[k])
        tb_fail($sformatf("chan %0d: tx_chan_ready %0d and %0d beats taken with %0d cells held over a quota of %0d",
                          QuotaFirst + k, tx_chan_ready[0][QuotaFirst+k],
                          quota_given[k] - given_before[k], quota_held(k), lowered[k]));
    cycles(1);
  end
  quota_check("lowered quotas, cells still held", raised);

  // Cells leave with credit, and the refill stops at the lowered quota. A
  // cap of 64 at B lets the held cells drain within the phase.
  back_on = 1;
  for (int k = 0; k < QuotaChans; k++) begin
    write_chan_reg(1, QuotaFirst + k, RegChanCap, ReleaseCap, ReleaseCap);
    env.sink[1].set_mode(QuotaFirst + k, CR_READY);
  end
  cycles(2000);
  for (int k = 0; k < QuotaChans; k++) begin
    write_chan_reg(1, QuotaFirst + k, RegChanCap, 0, 0);
    env.sink[1].set_mode(QuotaFirst + k, CR_STALLED);
  end
  cycles(500);
  quota_check("lowered quotas", lowered);

  // Drain and statistics
  quota_feed_stop = 1;
  env.sink[1].all_ready();
  drain(400000);
  cycles(200);
  for (int k = 0; k < QuotaChans; k++)
    check_chan_stats(0, QuotaFirst + k, quota_given[k], quota_given[k] * BeatBytes);
  for (int i = 0; i < 2; i++) check_count(i, EvTkeepErr, 0, "tkeep_err");
  check_paired_since_reset("end of test");
  finish_test();
endtask

// =============================================================================
// drr_quantum
// =============================================================================

bit          drr_feed_stop;
tb_packet    drr_last[2][DrrChans];
int unsigned drr_given[2][DrrChans];

// Single-beat bulk packets, one per channel at a time as in quota_change, so
// that the source never waits on a channel at its quota
task automatic drr_feed();
  while (!drr_feed_stop) begin
    for (int i = 0; i < 2; i++)
      for (int k = 0; k < DrrChans; k++) begin
        int unsigned c = DrrFirst[i] + k;
        tb_packet last = drr_last[i][k];
        if (last != null && last.last_accept_cycle < 0) continue;
        if (!tx_chan_ready[i][c]) continue;
        drr_last[i][k] = tb_packet::make(8'(c), 1'b0, BeatBytes);
        env.source[i].push(drr_last[i][k]);
        drr_given[i][k]++;
      end
    cycles(1);
  end
endtask

// Quanta from 0 to 500, one of them below the floor of 68, and no share
// above 0.45, so that the input of one beat a cycle keeps every channel
// backlogged
function automatic void draw_quanta(output int unsigned quanta[DrrChans], input int unsigned low);
  int unsigned largest, sum;
  do begin
    largest = 0;
    sum = 0;
    for (int k = 0; k < DrrChans; k++) begin
      quanta[k] = k == low % DrrChans ? $urandom % QuantumFloor : $urandom % 501;
      if (quanta[k] < QuantumFloor) sum += QuantumFloor;
      else sum += quanta[k];
      if (quanta[k] > largest) largest = quanta[k];
    end
  end while (real'(largest) / real'(sum) > 0.45);
endfunction

task automatic write_quanta(int unsigned inst, int unsigned quanta[DrrChans]);
  for (int k = 0; k < DrrChans; k++)
    write_chan_reg(inst, DrrFirst[inst] + k, QuantumAddr, quanta[k],
                   quanta[k] < QuantumFloor ? QuantumFloor : quanta[k]);
endtask

// Record shares of the backlogged channels over one window, against each
// quantum over the sum of the quanta
task automatic drr_window(string phase, int unsigned quanta[2][DrrChans]);
  longint unsigned start_records[2][DrrChans];
  cycles(DrrSettle);
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < DrrChans; k++)
      start_records[i][k] = env.monitor[i].chan_records[DrrFirst[i]+k];
  cycles(DrrWindow);
  for (int i = 0; i < 2; i++) begin
    longint unsigned total = 0;
    int unsigned quantum_sum = 0;
    for (int k = 0; k < DrrChans; k++) begin
      total += env.monitor[i].chan_records[DrrFirst[i]+k] - start_records[i][k];
      quantum_sum += quanta[i][k] < QuantumFloor ? QuantumFloor : quanta[i][k];
    end
    if (total == 0) tb_fail($sformatf("%s: dir %0d sent no record on its DRR channels", phase, i));
    for (int k = 0; k < DrrChans; k++) begin
      int unsigned quantum = quanta[i][k] < QuantumFloor ? QuantumFloor : quanta[i][k];
      longint unsigned sent = env.monitor[i].chan_records[DrrFirst[i]+k] - start_records[i][k];
      real share = real'(sent) / real'(total);
      real expected = real'(quantum) / real'(quantum_sum);
      $display("%s: dir %0d chan %0d quantum %0d sent %0d of %0d records, share %0.4f, expected %0.4f",
               phase, i, DrrFirst[i] + k, quantum, sent, total, share, expected);
      if (share - expected > DrrTolerance || expected - share > DrrTolerance)
        defer_fail($sformatf("%s: dir %0d chan %0d share %0.4f, expected %0.4f within %0.2f", phase,
                             i, DrrFirst[i] + k, share, expected, DrrTolerance));
    end
  end
endtask

// Four backlogged bulk channels each way at their own quanta, then new quanta
// written while they run. The quota keeps every channel within its share of
// the staging, so none of them runs dry behind the others.
task automatic test_drr_quantum();
  int unsigned quanta[2][DrrChans];
  int unsigned swapped[2][DrrChans];

  // Quanta of the seed
  for (int i = 0; i < 2; i++) begin
    draw_quanta(quanta[i], i);
    draw_quanta(swapped[i], i + 2);
  end

  // Setup
  bring_up();
  for (int i = 0; i < 2; i++) begin
    for (int k = 0; k < DrrChans; k++)
      write_chan_reg(i, DrrFirst[i] + k, QuotaAddr, DrrQuota, DrrQuota);
    write_quanta(i, quanta[i]);
  end
  fork
    drr_feed();
  join_none
  drr_window("first quanta", quanta);

  // New quanta while the channels run
  for (int i = 0; i < 2; i++) write_quanta(i, swapped[i]);
  drr_window("new quanta", swapped);

  // Drain and statistics
  drr_feed_stop = 1;
  drain(400000);
  cycles(200);
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < DrrChans; k++)
      check_chan_stats(i, DrrFirst[i] + k, drr_given[i][k], drr_given[i][k] * BeatBytes);
  check_paired_since_reset("end of test");
  finish_test();
endtask

// =============================================================================
// long_packets
// =============================================================================

// Bulk and latency packets longer than the staging buffer and the receive
// buffer, each way. When the last beat of the first bulk packet is taken, a
// short latency packet follows. It must leave within that bulk packet,
// because the latency class has strict priority and interleaves at any flit
// boundary.
task automatic test_long_packets();
  tb_packet bulk_first[2];
  tb_packet probe[2];
  tb_packet sent[2][$];
  longint unsigned packets[2][3];
  longint unsigned bytes[2][3];
  int unsigned lens[2][4];
  longint start;

  // Lengths of the seed, the first two above the 64 KiB receive buffer
  foreach (lens[i, n]) lens[i][n] = LongMin[n] + $urandom % (LongMax[n] - LongMin[n] + 1);

  // First bulk packet each way
  bring_up();
  for (int i = 0; i < 2; i++) begin
    bulk_first[i] = tb_packet::make(8'(LongFirst[i]), 1'b0, lens[i][0]);
    env.source[i].push(bulk_first[i]);
    sent[i].push_back(bulk_first[i]);
  end

  // Latency probe right behind it, then the other long packets
  start = tb_cycle;
  while (probe[0] == null || probe[1] == null) begin
    for (int i = 0; i < 2; i++) begin
      if (probe[i] != null || bulk_first[i].last_accept_cycle < 0) continue;
      probe[i] = tb_packet::make(8'(LongFirst[i] + 2), 1'b1, BeatBytes);
      env.source[i].push_urgent(probe[i]);
      sent[i].push_back(probe[i]);
      for (int n = 1; n < 4; n++) begin
        bit cls = n % 2;
        tb_packet p = tb_packet::make(8'(LongFirst[i] + cls), cls, lens[i][n]);
        env.source[i].push(p);
        sent[i].push_back(p);
      end
    end
    if (tb_cycle - start > 100000) tb_fail("long bulk packets not taken in 100000 cycles");
    cycles(1);
  end

  // Drain and order
  drain(400000);
  cycles(200);
  for (int i = 0; i < 2; i++) begin
    $display("dir %0d: bulk packet of %0d bytes taken in cycle %0d, its last record sent in cycle %0d; latency probe presented in cycle %0d, sent in cycle %0d",
             i, bulk_first[i].len, bulk_first[i].last_accept_cycle, bulk_first[i].eop_cycle,
             probe[i].present_cycle, probe[i].eop_cycle);
    if (probe[i].eop_cycle < 0 || probe[i].eop_cycle >= bulk_first[i].eop_cycle)
      defer_fail($sformatf("dir %0d: latency probe sent in cycle %0d, after the bulk packet ended in cycle %0d",
                           i, probe[i].eop_cycle, bulk_first[i].eop_cycle));
  end

  // Statistics
  for (int i = 0; i < 2; i++) begin
    foreach (sent[i][n]) begin
      int unsigned slot = sent[i][n].chan - LongFirst[i];
      packets[i][slot]++;
      bytes[i][slot] += sent[i][n].len;
    end
    for (int s = 0; s < 3; s++) check_chan_stats(i, LongFirst[i] + s, packets[i][s], bytes[i][s]);
  end
  check_paired_since_reset("end of test");
  finish_test();
endtask
