// =============================================================================
// tb_tests.svh : top-level tests, selected by +TEST=<name>
// =============================================================================

`include "tb_regs.svh"

string       test_name;
int unsigned seed;
int unsigned reset_access_delay;
string       deferred_failure;

`include "tb_steps.svh"

// Wire counts of both directions, when traffic does not drain. The steps
// shared with build B call it, so it stays outside the test class.
function automatic void report_wires();
  for (int d = 0; d < 2; d++)
    $display("wire dir %0d: flits %0d data %0d replayed %0d records %0d", d, env.monitor[d].flits,
             env.monitor[d].data_flits, env.monitor[d].replayed_flits, env.monitor[d].records);
endfunction

`include "tb_stat_taps.svh"

// =============================================================================
// Initialization hold of B
// =============================================================================

// Taken inside B, because the hold shows at the pins only as a late epoch
logic            b_sweep_busy;
longint unsigned b_sweep_cycles;
longint unsigned b_hold_cycles;

// A netlist keeps none of these names, and the reinit tests are not run on
// the reduced build, so the probe reads low there
`ifdef MC_REDUCED
assign b_sweep_busy = 1'b0;
`else
assign b_sweep_busy = g_dut[1].u_dut.sweep_busy;

always @(posedge clk) begin
  if (b_sweep_busy === 1'b1) begin
    b_sweep_cycles++;
    if (g_dut[1].u_dut.u_link_phy.u_fsm.state == mc_lane_pkg::T_EXCH &&
        g_dut[1].u_dut.u_link_phy.u_fsm.init_pending === 1'b1)
      b_hold_cycles++;
  end
end

// Cause of each NAK raised by a receive check, with +nak_trace
bit nak_trace;
initial nak_trace = $test$plusargs("nak_trace");

for (genvar i = 0; i < 2; i++) begin : g_nak_trace
  always @(posedge clk) begin
    if (nak_trace && g_dut[i].u_dut.u_rx_path.u_rxchk.raise === 1'b1 &&
        (g_dut[i].u_dut.u_rx_path.u_rxchk.nak_q == 2'd0 || g_dut[i].u_dut.u_rx_path.u_rxchk.expire))
      $display("[%0d] %s receive check: seq %0d expected %0d, %s", tb_cycle, i == 0 ? "A" : "B",
               g_dut[i].u_dut.u_rx_path.u_rxchk.hdr.seq, g_dut[i].u_dut.u_rx_path.u_rxchk.exp_q,
               g_dut[i].u_dut.u_rx_path.u_rxchk.refuse ? "refused for room" :
               g_dut[i].u_dut.u_rx_path.u_rxchk.gap ? "gap" : "bad flit");
  end
end
`endif

// =============================================================================
// Test methods
// =============================================================================

// Tests are class methods because Verilator inlines module tasks into the
// initial process, which then compiles as one coroutine of about 80,000 lines.
// A method compiles as a coroutine of its own. Test files are included
// inside the class.
class tb_tests;

// =============================================================================
// Link steps
// =============================================================================

// Both directions carry flits of a new epoch
task automatic wait_link_up(int unsigned timeout);
  longint start = tb_cycle;
  forever begin
    if ((env.monitor[0].active || env.monitor[0].blind) && env.monitor[1].active &&
        tb_cycle - env.monitor[1].last_flit_cycle < 4 &&
        (env.monitor[0].blind || tb_cycle - env.monitor[0].last_flit_cycle < 4) &&
        (!env.monitor[0].expect_init || env.monitor[0].blind) && !env.monitor[1].expect_init)
      break;
    if (tb_cycle - start > timeout) tb_fail($sformatf("link not active after %0d cycles", timeout));
    cycles(8);
  end
  $display("[%0d] flits flow both ways", tb_cycle);
  cycles(64);
endtask

// Both instances held in reset for 20 cycles, with the lanes locking anew
task automatic reset_both();
  for (int i = 0; i < 2; i++) begin
    env.rst_n[i] = 0;
    env.lane[i].restart_lock(tb_cycle);
  end
  cycles(20);
  for (int i = 0; i < 2; i++) env.rst_n[i] = 1;
endtask

task automatic bring_up();
  reset_both();
  wait_link_up(200000);

  // Initial credit updates cross the link once
  cycles(600);
  model_progress();
endtask

// B counted a CRC error of A to B and A replayed
task automatic check_crc_replayed();
  check_count_min(1, EvCrcErr, 1, "crc_err");
  check_count_min(0, EvReplay, 1, "replay");
endtask

task automatic finish_test();
  drain(400000);
  cycles(200);
  for (int i = 0; i < 2; i++) begin
    check_count(i, EvRecDrop, 0, "rec_drop");
    foreach (env.sink[i].open[c])
      if (env.sink[i].open[c])
        tb_fail($sformatf("inst %0d chan %0d: packet left open at the output", i, c));
  end
  env.model.report();
  if (deferred_failure != "") tb_fail(deferred_failure);
  for (int d = 0; d < 2; d++)
    $display("wire dir %0d: flits %0d data %0d replayed %0d idle %0d nak %0d releases %0d wraps %0d",
             d, env.monitor[d].flits, env.monitor[d].data_flits, env.monitor[d].replayed_flits,
             env.monitor[d].idle_flits, env.monitor[d].nak_flits, env.monitor[d].releases,
             env.monitor[d].seq_wraps);
  $display("TEST PASSED %s seed %0d cycles %0d", test_name, seed, tb_cycle);
  $finish;
endtask

// =============================================================================
// Traffic
// =============================================================================

function automatic void send_random(int unsigned inst, int unsigned count, int unsigned first_chan,
                                    int unsigned chans, int unsigned min_len, int unsigned max_len,
                                    int unsigned latency_pct);
  for (int k = 0; k < count; k++) begin
    bit [7:0] chan = 8'(first_chan + ($urandom % chans));
    int unsigned len = min_len + ($urandom % (max_len - min_len + 1));
    bit cls = ($urandom % 100) < latency_pct;
    env.source[inst].push(tb_packet::make(chan, cls, len));
  end
endfunction

function automatic void send_randomized(int unsigned inst, int unsigned count,
                                        int unsigned first_chan, int unsigned chans,
                                        int unsigned latency_pct);
  for (int k = 0; k < count; k++) begin
    tb_packet p = new();
    if (!p.randomize() with {
          chan inside {[first_chan : first_chan + chans - 1]};
          cls dist {1 := latency_pct, 0 := 100 - latency_pct};
        })
      tb_fail("packet randomization failed");
    env.source[inst].push(p);
  end
endfunction

// =============================================================================
// Reset of one instance
// =============================================================================

// Holds the instance in reset, then presents an APB read and an AXI beat in
// the first cycle after rst_n rises
task automatic reset_instance(int unsigned inst, int unsigned length, output tb_apb_req first_apb,
                              output tb_packet first_packet);
  bit          honor;
  int unsigned gap;
  $display("[%0d] reset of instance %0d", tb_cycle, inst);
  env.rst_n[inst] = 0;
  env.source[inst].hold = 1;
  env.monitor[0].expect_init = 1;
  env.monitor[1].expect_init = 1;

  // Transfers of the edge that asserts reset still count
  cycles(1);
  env.source[inst].abandon();
  env.sink[inst].reset_state();
  env.model.instance_reset(inst);
  cycles(length);

  // A nonzero +reset_access_delay moves both accesses later, to separate a
  // first-cycle fault from a reset fault
  first_packet = tb_packet::make(8'(77 % N), 1'b0, 100);
  env.rst_n[inst] = 1;
  if (reset_access_delay > 0) cycles(reset_access_delay);
  env.source[inst].push_urgent(first_packet);
  first_apb = env.apb[inst].post(0, RegId);
  env.source[inst].hold = 0;

  // tx_chan_ready is still low in this cycle, so the beat ignores it, and a
  // random source gap must not hide the beat either
  honor = env.source[inst].honor_ready;
  gap = env.source[inst].gap_pct;
  env.source[inst].honor_ready = 0;
  env.source[inst].gap_pct = 0;
  cycles(1);
  env.source[inst].honor_ready = honor;
  env.source[inst].gap_pct = gap;
  if (!env.source[inst].tvalid || !env.apb[inst].psel)
    tb_fail("access not presented in the first cycle after reset");
endtask

task automatic check_first_access(tb_apb_req first_apb, tb_packet first_packet);
  apb_wait(first_apb);
  if (first_apb.err || first_apb.rdata != IdValue)
    tb_fail($sformatf("first APB read after reset returned %h err %0d", first_apb.rdata,
                      first_apb.err));
  $display("first APB read after reset completed in %0d cycles",
           first_apb.end_cycle - first_apb.start_cycle);
  if (first_packet.deliver_cycle < 0)
    tb_fail("packet presented in the first cycle after reset was not delivered");
endtask

// =============================================================================
// Tests
// =============================================================================

task automatic test_bringup();
  bit [31:0] value;
  int unsigned state, tx_width, rx_width;
  bring_up();
  for (int i = 0; i < 2; i++) begin
    apb_read(i, RegId, value);
    if (value != IdValue) tb_fail($sformatf("inst %0d ID %h", i, value));
    apb_read(i, RegVersion, value);
    if (value != VersionValue) tb_fail($sformatf("inst %0d VERSION %h", i, value));
    read_status(i, state, tx_width, rx_width);
    if (state != StateActive) tb_fail($sformatf("inst %0d STATE %0d with flits flowing", i, state));
    if (tx_width != WidthX8 || rx_width != WidthX8)
      tb_fail($sformatf("inst %0d widths tx %0d rx %0d, expected x8", i, tx_width, rx_width));
  end
  // Unmapped address and a reservation write while active both answer PSLVERR
  for (int i = 0; i < 2; i++) begin
    tb_apb_req r = env.apb[i].post(0, RegUnmapped);
    apb_wait(r);
    if (!r.err || r.rdata != 0)
      tb_fail($sformatf("inst %0d unmapped read: err %0d data %h", i, r.err, r.rdata));
    r = env.apb[i].post(1, RegChanResv, 32'd8);
    apb_wait(r);
    if (!r.err) tb_fail($sformatf("inst %0d CHAN_RESV write while active was accepted", i));
    apb_read(i, RegChanResv, value);
    if (value != 32'd4) tb_fail($sformatf("inst %0d CHAN_RESV reads %0d after a refused write", i, value));
  end

  cycles(3000);
  for (int d = 0; d < 2; d++) begin
    if (env.monitor[d].idle_flits < 3000 || env.monitor[d].data_flits != 0)
      tb_fail($sformatf("dir %0d: %0d idle and %0d data flits on an idle link", d,
                        env.monitor[d].idle_flits, env.monitor[d].data_flits));
    if (env.monitor[d].activations != 1) tb_fail($sformatf("dir %0d left the active state", d));
  end
  for (int i = 0; i < 2; i++) begin
    check_count(i, EvCrcErr, 0, "crc_err");
    check_count(i, EvRetrain, 0, "retrain");
  end
  finish_test();
endtask

task automatic test_single_packet();
  bring_up();
  env.source[0].push(tb_packet::make(8'd3, 1'b0, 100));
  env.source[1].push(tb_packet::make(8'd250, 1'b1, 64));
  drain(20000);
  if (env.model.delivered[0] != 1 || env.model.delivered[1] != 1)
    tb_fail("one packet each way was not delivered");
  finish_test();
endtask

task automatic test_random_traffic();
  for (int d = 0; d < 2; d++) begin
    env.lane[d].randomize_skew(12);
    env.lane[d].gap_pct = 2;
  end
  env.lane[1].reverse_lanes();
  bring_up();

  // Backpressure of every kind
  env.source[0].gap_pct = 10;
  env.source[1].gap_pct = 5;
  env.source[1].honor_ready = 0;
  for (int i = 0; i < 2; i++) begin
    env.sink[i].ready_pct = 70;
    for (int c = 0; c < 4; c++) env.sink[i].set_mode(40 + c, CR_RANDOM);
    env.sink[i].set_mode(50, CR_STALLED);
    env.sink[i].set_mode(51, CR_STALLED);
  end

  send_randomized(0, 200, 40, 24, 20);
  send_randomized(1, 200, 40, 24, 20);
  send_random(0, 400, 40, 24, 1, 1024, 20);
  send_random(1, 400, 40, 24, 1, 1024, 20);
  cycles(4000);
  for (int i = 0; i < 2; i++) begin
    env.sink[i].set_mode(50, CR_READY);
    env.sink[i].set_mode(51, CR_READY);
  end
  finish_test();
endtask

// Mixed classes on one channel while bulk traffic saturates the link
task automatic test_mixed_class();
  bring_up();
  for (int k = 0; k < 300; k++) begin
    env.source[0].push(tb_packet::make(8'(100 + k % 16), 1'b0, 256));
    env.source[1].push(tb_packet::make(8'(100 + k % 16), 1'b0, 256));
    if (k % 3 == 0) begin
      env.source[0].push(tb_packet::make(8'd7, k % 2 == 0, 32 + $urandom % 300));
      env.source[1].push(tb_packet::make(8'd7, k % 2 == 1, 32 + $urandom % 300));
    end
  end
  finish_test();
endtask

// Sequence numbers wrap at 1,024 and the channel's credit counters at 4,096
task automatic test_wrap();
  bring_up();
  send_random(0, 1100, 9, 1, 97, 128, 0);
  send_random(1, 300, 9, 4, 1, 256, 10);
  drain(400000);
  $display("sequence wraps %0d, chan 9 records %0d, chan 9 limit %0d", env.monitor[0].seq_wraps,
           env.monitor[0].consumed_abs[9], env.monitor[0].limit_abs[9]);
  if (env.monitor[0].seq_wraps < 2) tb_fail("sequence numbers did not wrap twice");
  if (env.monitor[0].consumed_abs[9] <= 4096 || env.monitor[0].limit_abs[9] <= 4096)
    tb_fail("credit counters of chan 9 did not wrap");
  finish_test();
endtask

// Tiny packets to stalled consumers exhaust the receive pool
task automatic test_pool_exhaust();
  longint unsigned sum;
  bring_up();
  for (int c = 0; c < 200; c++) env.sink[1].set_mode(c, CR_STALLED);
  send_random(0, 3000, 0, 200, 1, 8, 10);
  send_random(1, 200, 0, 32, 1, 300, 10);
  for (int t = 0; t < 100; t++) begin
    cycles(50);
    sum = 0;
    for (int c = 0; c < 256; c++) sum += env.monitor[0].limit_abs[c];
    if (sum > rx_cells_total())
      tb_fail($sformatf("advertised cells %0d exceed the receive buffer with nothing freed", sum));
  end
  $display("[%0d] pool held: %0d cells advertised, %0d records sent", tb_cycle, sum,
           env.monitor[0].records);
  if (sum + 64 < rx_cells_total())
    tb_fail($sformatf("pool not exhausted: %0d cells advertised", sum));
  env.sink[1].all_ready();
  finish_test();
endtask

function automatic longint unsigned rx_cells_total();
  return CFG_A.rx_cells;
endfunction

task automatic run_reset_mid(int unsigned inst);
  tb_apb_req first_apb;
  tb_packet first_packet;
  bring_up();
  send_random(0, 400, 0, 16, 1, 600, 20);
  send_random(1, 400, 0, 16, 1, 600, 20);
  cycles(1500 + $urandom % 500);
  reset_instance(inst, 20, first_apb, first_packet);
  wait_link_up(200000);
  send_random(0, 100, 0, 16, 1, 600, 20);
  send_random(1, 100, 0, 16, 1, 600, 20);
  drain(400000);
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// A stalled consumer holds about 500 cells when its peer resets
task automatic test_reset_stalled();
  tb_apb_req first_apb;
  tb_packet first_packet;
  int unsigned must = 0;
  bring_up();
  env.sink[1].set_mode(20, CR_STALLED);
  send_random(0, 260, 20, 1, 64, 64, 0);
  send_random(1, 200, 30, 8, 1, 300, 10);

  // A stalled channel grows only as its cells arrive, so it gains its
  // reservation of 4 cells per credit round trip (about 220 cycles over the
  // 96-cycle lanes). Reaching 500 cells takes about 28,000 cycles.
  for (int t = 0; t < 800 && env.monitor[0].consumed_abs[20] < 500; t++) cycles(50);
  cycles(400);
  $display("[%0d] chan 20 holds %0d records", tb_cycle, env.monitor[0].consumed_abs[20]);
  // A short hold still runs the reset, and fails the test at the end
  if (env.monitor[0].consumed_abs[20] < 450)
    deferred_failure = $sformatf("stalled channel held only %0d cells, limit %0d",
                                 env.monitor[0].consumed_abs[20], env.monitor[0].limit_abs[20]);
  reset_instance(0, 20, first_apb, first_packet);
  foreach (env.model.expected[0][20][i]) if (env.model.expected[0][20][i].must_deliver) must++;
  $display("%0d held packets must still be delivered", must);
  if (must < 150) tb_fail($sformatf("only %0d held packets acknowledged before the reset", must));
  wait_link_up(200000);
  send_random(0, 200, 30, 8, 1, 300, 10);
  cycles(1000);
  env.sink[1].all_ready();
  drain(400000);
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// A lane of A to B is lost during the exchange that follows a reset of A
task automatic test_lane_kill();
  tb_apb_req first_apb;
  tb_packet first_packet;
  int unsigned state, tx_width, rx_width;
  bit killed = 0;
  bring_up();
  send_random(0, 200, 0, 16, 1, 600, 20);
  send_random(1, 200, 0, 16, 1, 600, 20);
  cycles(1500);
  reset_instance(0, 20, first_apb, first_packet);
  // B first notices the reset and leaves the active state
  state = StateActive;
  for (int t = 0; t < 20000 && state == StateActive; t++) read_status(1, state, tx_width, rx_width);
  if (state == StateActive) tb_fail("B never left the active state after the reset of A");

  // Kill in the exchange, or as soon as the link is back if it was missed
  for (int t = 0; t < 20000 && !killed; t++) begin
    read_status(1, state, tx_width, rx_width);
    if (state == StateExchange || state == StateActive) begin
      env.lane[0].kill(5);
      killed = 1;
      $display("[%0d] lane 5 of A to B killed in state %0d", tb_cycle, state);
    end
  end
  if (!killed) tb_fail("exchange never reached after the reset");
  wait_link_up(400000);
  read_status(0, state, tx_width, rx_width);
  if (tx_width == WidthX8) tb_fail("A still transmits at x8 with a lane lost");
  read_status(1, state, tx_width, rx_width);
  if (rx_width == WidthX8) tb_fail("B still receives at x8 with a lane lost");
  send_random(0, 200, 0, 16, 1, 600, 20);
  send_random(1, 200, 0, 16, 1, 600, 20);
  drain(400000);
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

task automatic test_crc_first();
  bring_up();
  env.lane[0].corrupt_seq = 0;
  send_random(0, 20, 0, 4, 1, 300, 20);
  send_random(1, 20, 0, 4, 1, 300, 20);
  drain(50000);
  if (env.lane[0].corrupt_done != 1) tb_fail("first data flit was not corrupted");
  if (env.monitor[0].replayed_flits == 0) tb_fail("no flit replayed after the corrupted flit");
  check_crc_replayed();
  finish_test();
endtask

task automatic test_crc_wrap();
  bring_up();
  send_random(0, 1400, 0, 8, 40, 64, 10);
  send_random(1, 300, 0, 8, 1, 300, 10);
  while (env.monitor[0].next_abs < 1000) begin
    if (env.source[0].idle()) tb_fail("traffic ended before the sequence wrap");
    cycles(1);
  end
  env.lane[0].corrupt_seq = 0;
  drain(100000);
  if (env.lane[0].corrupt_done != 1) tb_fail("first flit after the wrap was not corrupted");
  if (env.monitor[0].seq_wraps == 0) tb_fail("sequence did not wrap");
  check_crc_replayed();
  finish_test();
endtask

task automatic test_idle_errors();
  int unsigned hits = 12;
  bring_up();
  for (int k = 0; k < hits; k++) begin
    env.lane[0].corrupt_idle_count = 1;
    env.lane[1].corrupt_idle_count = 1;
    cycles(400);
  end
  cycles(2000);
  for (int d = 0; d < 2; d++) begin
    if (env.lane[d].corrupt_done != hits) tb_fail($sformatf("dir %0d: corruption not applied", d));
    if (env.monitor[d].activations != 1) tb_fail($sformatf("dir %0d retrained on idle errors", d));
  end
  for (int i = 0; i < 2; i++) begin
    check_count(i, EvCrcErr, hits, "crc_err");
    check_count(i, EvRetrain, 0, "retrain");
  end
  send_random(0, 5, 0, 4, 1, 300, 20);
  send_random(1, 5, 0, 4, 1, 300, 20);
  finish_test();
endtask

// =============================================================================
// Measurements
// =============================================================================

// Marker columns that fell between the measured words of each figure come
// back separately, because each one adds a cycle that the targets allow. On
// the receive side those are the columns between the packet's first and last
// lane words. A marker after the last lane word does not delay the packet.
task automatic latency_sample(int unsigned inst, bit [7:0] chan, output longint tx_lat,
                              output longint rx_lat, output int tx_markers,
                              output int rx_markers);
  tb_packet p = tb_packet::make(chan, 1'b1, 64);
  longint unsigned markers_seen = env.monitor[inst].markers;
  longint marker_cycles[$];
  longint arrival;
  env.source[inst].push_urgent(p);
  for (int t = 0; t < 5000 && p.deliver_cycle < 0; t++) begin
    cycles(1);
    if (env.monitor[inst].markers != markers_seen) begin
      marker_cycles.push_back(tb_cycle);
      markers_seen = env.monitor[inst].markers;
    end
  end
  if (p.deliver_cycle < 0) tb_fail("latency packet not delivered");

  arrival    = p.sop_cycle + env.lane[inst].delay;
  tx_lat     = p.eop_cycle - p.present_cycle;
  rx_lat     = p.deliver_cycle - arrival;
  tx_markers = 0;
  rx_markers = 0;
  foreach (marker_cycles[k]) begin
    if (marker_cycles[k] > p.present_cycle && marker_cycles[k] < p.eop_cycle) tx_markers++;
    if (marker_cycles[k] > p.sop_cycle && marker_cycles[k] < p.eop_cycle) rx_markers++;
  end
  $display("latency probe inst %0d chan %0d: TVALID %0d, accepted %0d, first flit %0d, last flit %0d, TLAST %0d, markers %0d/%0d",
           inst, chan, p.present_cycle, p.accept_cycle, p.sop_cycle, p.eop_cycle, p.deliver_cycle,
           tx_markers, rx_markers);
endtask

task automatic latency_probe(int unsigned inst, bit [7:0] chan, output longint tx_lat,
                             output longint rx_lat);
  int tx_markers, rx_markers;
  latency_sample(inst, chan, tx_lat, rx_lat, tx_markers, rx_markers);
endtask

task automatic test_latency_idle();
  longint tx_lat, rx_lat, tx_max = 0, rx_max = 0;
  int     tx_markers, rx_markers;
  bring_up();
  for (int k = 0; k < 6; k++) begin
    latency_sample(k % 2, 8'(5 + k), tx_lat, rx_lat, tx_markers, rx_markers);
    if (tx_lat - tx_markers > tx_max) tx_max = tx_lat - tx_markers;
    if (rx_lat - rx_markers > rx_max) rx_max = rx_lat - rx_markers;
    cycles(300);
  end
  measure("tx_latency_tvalid_to_last_lane_word", real'(tx_max), "cycles", 8.0, 1);
  measure("rx_latency_first_lane_word_to_tlast", real'(rx_max), "cycles", 12.0, 1);
  finish_test();
endtask

// Latency-class probes each way on an idle link, then behind bulk in both
// directions, over the transmit and the receive figure
task automatic test_latency_bulk();
  longint          tx_lat, rx_lat, bulk_start;
  int              tx_markers, rx_markers;
  longint          idle_tx[2] = '{0, 0};
  longint          idle_rx[2] = '{0, 0};
  longint          bulk_tx[2] = '{0, 0};
  longint          bulk_rx[2] = '{0, 0};
  longint unsigned bulk_bytes[2];
  string           way[2] = '{"a_to_b", "b_to_a"};
  bring_up();

  // Idle reference
  for (int k = 0; k < 6; k++) begin
    int unsigned d = k % 2;
    latency_sample(d, 8'd200, tx_lat, rx_lat, tx_markers, rx_markers);
    if (tx_lat - tx_markers > idle_tx[d]) idle_tx[d] = tx_lat - tx_markers;
    if (rx_lat - rx_markers > idle_rx[d]) idle_rx[d] = rx_lat - rx_markers;
    cycles(300);
  end

  // Saturating bulk both ways
  for (int d = 0; d < 2; d++)
    for (int k = 0; k < 3000; k++)
      env.source[d].push(tb_packet::make(8'(100 + k % 16), 1'b0, 256));
  cycles(2000);
  foreach (bulk_bytes[d]) bulk_bytes[d] = env.monitor[d].user_bytes;
  bulk_start = tb_cycle;

  // Probes behind bulk
  for (int k = 0; k < 20; k++) begin
    int unsigned d = k % 2;
    latency_sample(d, 8'd200, tx_lat, rx_lat, tx_markers, rx_markers);
    if (tx_lat - tx_markers > bulk_tx[d]) bulk_tx[d] = tx_lat - tx_markers;
    if (rx_lat - rx_markers > bulk_rx[d]) bulk_rx[d] = rx_lat - rx_markers;
    for (int s = 0; s < 2; s++)
      if (env.source[s].pending_count < 100)
        tb_fail($sformatf("inst %0d: bulk traffic ran out during the probes", s));
    cycles(150 + $urandom % 50);
  end

  // Figures
  for (int d = 0; d < 2; d++) begin
    $display("latency packet %s: transmit idle %0d, behind bulk %0d, receive idle %0d, behind bulk %0d cycles",
             way[d], idle_tx[d], bulk_tx[d], idle_rx[d], bulk_rx[d]);
    $display("bulk load %s during the probes: %0.1f %% of payload", way[d],
             100.0 * real'(env.monitor[d].user_bytes - bulk_bytes[d]) /
             (real'(PayBytes) * real'(tb_cycle - bulk_start)));
  end
  for (int d = 0; d < 2; d++) begin
    measure({"latency_extra_behind_bulk_tx_", way[d]}, real'(bulk_tx[d] - idle_tx[d]), "cycles",
            2.0, 1);
    measure({"latency_extra_behind_bulk_rx_", way[d]}, real'(bulk_rx[d] - idle_rx[d]), "cycles",
            2.0, 1);
  end
  finish_test();
endtask

task automatic credit_round(int unsigned first, bit after_nak);
  for (int c = first; c < first + 8; c++) begin
    env.sink[1].set_mode(c, CR_STALLED);
    env.source[0].push(tb_packet::make(8'(c), 1'b0, 64));
  end
  cycles(800);

  // A corrupted flit from B draws a NAK, and B's calendar then takes every
  // second header
  if (after_nak) begin
    env.lane[1].corrupt_idle_count = 1;
    cycles(230);
  end

  // Every receive update has been sent, so the next increase comes from a free
  for (int c = first; c < first + 8; c++) begin
    env.sink[1].watch[c] = 1;
    env.sink[1].watch_base_cells[c] = env.sink[1].cells_freed[c];
    env.sink[1].watch_base_limit[c] = env.monitor[0].limit_abs[c];
  end
  env.sink[1].credit_wire = env.monitor[0];
  for (int c = first; c < first + 8; c++) env.sink[1].set_mode(c, CR_READY);
  cycles(300);
  for (int c = first; c < first + 8; c++) env.sink[1].watch[c] = 0;
  if (env.monitor[0].watches.size() != 0)
    tb_fail($sformatf("%0d freed cells never reached a header", env.monitor[0].watches.size()));
endtask

function automatic longint max_credit_sample(int unsigned from);
  longint lag_max = 0;
  for (int i = from; i < env.monitor[0].credit_samples.size(); i++)
    if (env.monitor[0].credit_samples[i] > lag_max) lag_max = env.monitor[0].credit_samples[i];
  return lag_max;
endfunction

task automatic test_credit_return();
  longint plain_max, nak_max;
  int unsigned plain_samples;
  bring_up();
  for (int round = 0; round < 4; round++) credit_round(10 + 8 * round, 0);
  plain_samples = env.monitor[0].credit_samples.size();
  plain_max = max_credit_sample(0);
  credit_round(50, 1);
  nak_max = max_credit_sample(plain_samples);
  $display("%0d credit return samples, %0d after a NAK", plain_samples,
           env.monitor[0].credit_samples.size() - plain_samples);
  if (plain_samples < 32 || env.monitor[0].credit_samples.size() - plain_samples < 8)
    tb_fail("too few credit return samples");
  if (env.lane[1].corrupt_done != 1) tb_fail("no flit corrupted before the last round");
  measure("credit_return_8_pending", real'(plain_max), "cycles", 12.0, 1);
  measure("credit_return_8_pending_after_nak", real'(nak_max), "cycles", 12.0, 1);
  finish_test();
endtask

task automatic test_throughput();
  longint unsigned bytes_start[2];
  longint start;
  int unsigned window = 5000;
  real ratio[2];
  bring_up();
  for (int k = 0; k < 1800; k++) begin
    env.source[0].push(tb_packet::make(8'(64 + k % 32), 1'b0, 256));
    env.source[1].push(tb_packet::make(8'(64 + k % 32), 1'b0, 256));
  end
  cycles(3000);
  for (int d = 0; d < 2; d++) bytes_start[d] = env.monitor[d].user_bytes;
  start = tb_cycle;
  cycles(window);
  for (int d = 0; d < 2; d++) begin
    if (env.source[d].pending_count < 32) tb_fail("offered load ran out in the window");
    ratio[d] = 100.0 * real'(env.monitor[d].user_bytes - bytes_start[d]) /
               (real'(PayBytes) * real'(tb_cycle - start));
  end
  measure("throughput_a_to_b", ratio[0], "percent", 92.0, 0);
  measure("throughput_b_to_a", ratio[1], "percent", 92.0, 0);
  finish_test();
endtask

// =============================================================================
// Corrupted-flit stall
// =============================================================================

// Cycle of each event, taken at the falling edge on the ports of both tops
typedef struct {
  longint a_tx_first;
  longint a_tx_replay;
  longint b_rx_first;
  longint b_rx_replay;
  longint b_tx_nak;
  longint a_rx_nak;
  longint a_tx_before;
  longint a_rx_ack;
} stall_events_t;

function automatic bit column_is_data(bit [FlitW-1:0] column, bit [SeqW-1:0] seq);
  mc_link_hdr_t hdr = mc_link_hdr_t'(column[63:0]);
  return hdr.ftype inside {FT_DATA, FT_DATA_NAK} && hdr.seq == seq;
endfunction

function automatic bit column_is_nak(bit [FlitW-1:0] column);
  mc_link_hdr_t hdr = mc_link_hdr_t'(column[63:0]);
  return hdr.ftype inside {FT_IDLE_NAK, FT_DATA_NAK};
endfunction

function automatic bit column_acks(bit [FlitW-1:0] column, bit [SeqW-1:0] seq);
  mc_link_hdr_t hdr = mc_link_hdr_t'(column[63:0]);
  return hdr.ftype != FT_TRAIN && hdr.ack == seq;
endfunction

// The stall is the time from the cycle the corrupted copy of flit S is on
// B's phy_rx_data to the cycle its replayed copy is there. The lanes have no
// skew, so every lane is the slowest one. The wire and PHY round trip is the
// A to B transit of the corrupted flit plus the B to A transit of its NAK.
task automatic test_crc_stall();
  stall_events_t ev = '{default: -1};
  bit [SeqW-1:0] target;
  longint stall, round_trip, ack_trip;
  real stall_target;
  bring_up();

  // Steady data stream from A to B
  for (int k = 0; k < 900; k++) env.source[0].push(tb_packet::make(8'(64 + k % 32), 1'b0, 256));
  cycles(2000);
  if (env.source[0].pending_count < 200) tb_fail("offered load ran out before the corruption");
  target = SeqW'(env.monitor[0].next_seq + 16);
  env.lane[0].word_min = 1;
  env.lane[0].corrupt_seq = int'(target);
  $display("[%0d] corrupting data flit %0d of A to B", tb_cycle, target);

  for (int t = 0; t < 4000 && (ev.b_rx_replay < 0 || ev.a_rx_ack < 0); t++) begin
    cycles(1);

    // A transmit port
    if (phy_tx_valid[0] && phy_tx_ready[0]) begin
      if (ev.a_tx_before < 0 && column_is_data(phy_tx_data[0], target - 1'b1))
        ev.a_tx_before = tb_cycle;
      if (column_is_data(phy_tx_data[0], target)) begin
        if (ev.a_tx_first < 0) ev.a_tx_first = tb_cycle;
        else if (ev.a_tx_replay < 0) ev.a_tx_replay = tb_cycle;
      end
    end

    // B receive port
    if (&phy_rx_valid[1] && column_is_data(phy_rx_data[1], target)) begin
      if (ev.b_rx_first < 0) ev.b_rx_first = tb_cycle;
      else if (ev.b_rx_replay < 0) ev.b_rx_replay = tb_cycle;
    end

    // NAK from B to A
    if (ev.b_rx_first >= 0 && ev.b_tx_nak < 0 && phy_tx_valid[1] && phy_tx_ready[1] &&
        column_is_nak(phy_tx_data[1]))
      ev.b_tx_nak = tb_cycle;
    if (ev.b_tx_nak >= 0 && ev.a_rx_nak < 0 && &phy_rx_valid[0] && column_is_nak(phy_rx_data[0]))
      ev.a_rx_nak = tb_cycle;

    // Acknowledge of flit S-1 back at A
    if (ev.a_tx_before >= 0 && ev.a_rx_ack < 0 && &phy_rx_valid[0] &&
        column_acks(phy_rx_data[0], target))
      ev.a_rx_ack = tb_cycle;
  end

  if (env.lane[0].corrupt_done != 1) tb_fail("data flit was not corrupted");
  if (ev.b_rx_replay < 0 || ev.a_rx_nak < 0 || ev.a_tx_replay < 0 || ev.a_rx_ack < 0)
    tb_fail($sformatf("replay of flit %0d not seen: A tx %0d/%0d, B rx %0d/%0d, NAK %0d/%0d",
                      target, ev.a_tx_first, ev.a_tx_replay, ev.b_rx_first, ev.b_rx_replay,
                      ev.b_tx_nak, ev.a_rx_nak));

  // Figures
  stall        = ev.b_rx_replay - ev.b_rx_first;
  round_trip   = (ev.b_rx_first - ev.a_tx_first) + (ev.a_rx_nak - ev.b_tx_nak);
  ack_trip     = ev.a_rx_ack - ev.a_tx_before;
  stall_target = round_trip == 192 ? real'(round_trip + 32) : 224.0;
  $display("flit %0d: A tx %0d, B rx %0d, NAK B tx %0d, NAK A rx %0d, replay A tx %0d, B rx %0d",
           target, ev.a_tx_first, ev.b_rx_first, ev.b_tx_nak, ev.a_rx_nak, ev.a_tx_replay,
           ev.b_rx_replay);
  $display("stall parts: NAK path %0d, wire and PHY %0d, replay start %0d, acknowledge round trip %0d",
           ev.b_tx_nak - ev.b_rx_first, round_trip, ev.a_tx_replay - ev.a_rx_nak, ack_trip);
  measure("corrupted_flit_stall", real'(stall), "cycles", stall_target, 1);
  measure("round_trip_wire_phy", real'(round_trip), "cycles", 192.0, 1);

  check_crc_replayed();
  finish_test();
endtask

// =============================================================================
// Throughput with held credit
// =============================================================================

localparam int unsigned BulkFirstChan = 64;
localparam int unsigned BulkChans     = 32;
localparam int unsigned BurstChan     = 10;
localparam int unsigned StallChan     = 20;

function automatic int unsigned bulk_pending(int unsigned inst);
  int unsigned count = 0;
  for (int c = BulkFirstChan; c < BulkFirstChan + BulkChans; c++)
    count += env.source[inst].pending[c].size();
  return count;
endfunction

// Same load and window as the throughput test, on channels 64 to 95
task automatic bulk_throughput(string label);
  longint unsigned bytes_start[2];
  longint start;
  int unsigned window = 5000;
  real ratio[2];
  longint unused_sum[2] = '{0, 0};
  longint window_sum[2] = '{0, 0};
  longint records_start[2];
  int unsigned not_ready[2] = '{0, 0};
  for (int k = 0; k < 1800; k++)
    for (int i = 0; i < 2; i++)
      env.source[i].push(tb_packet::make(8'(BulkFirstChan + k % BulkChans), 1'b0, 256));
  cycles(3000);
  for (int d = 0; d < 2; d++) begin
    bytes_start[d]   = env.monitor[d].user_bytes;
    records_start[d] = env.monitor[d].records;
  end
  start = tb_cycle;

  // Credit window, unused credit and staging room of the bulk channels
  for (int t = 0; t < window / 100; t++) begin
    cycles(100);
    for (int d = 0; d < 2; d++)
      for (int c = BulkFirstChan; c < BulkFirstChan + BulkChans; c++) begin
        unused_sum[d] += unused_credit(d, c);
        window_sum[d] += env.monitor[d].limit_abs[c] - longint'(env.model.rx_bytes[d][c] / CellBytes);
        if (!tx_chan_ready[d][c]) not_ready[d]++;
      end
  end

  for (int d = 0; d < 2; d++) begin
    if (bulk_pending(d) < BulkChans) tb_fail("offered load ran out in the window");
    ratio[d] = 100.0 * real'(env.monitor[d].user_bytes - bytes_start[d]) /
               (real'(PayBytes) * real'(tb_cycle - start));
    $display("bulk dir %0d: mean unused credit %0.1f cells, tx_chan_ready low in %0.1f %% of samples",
             d, real'(unused_sum[d]) / real'(window / 100),
             100.0 * real'(not_ready[d]) / real'(BulkChans * (window / 100)));
    $display("bulk dir %0d: window %0.1f cells, %0.2f records per cycle, credit loop %0.1f cycles", d,
             real'(window_sum[d]) / real'(window / 100),
             real'(env.monitor[d].records - records_start[d]) / real'(tb_cycle - start),
             real'(window_sum[d]) / real'(window / 100) * real'(tb_cycle - start) /
             real'(env.monitor[d].records - records_start[d]));
  end
  $display("throughput %s: A to B %0.1f %%, B to A %0.1f %%", label, ratio[0], ratio[1]);
  measure($sformatf("throughput_%s_a_to_b", label), ratio[0], "percent", 92.0, 0);
  measure($sformatf("throughput_%s_b_to_a", label), ratio[1], "percent", 92.0, 0);
endtask

function automatic longint unused_credit(int unsigned dir, int unsigned chan);
  return env.monitor[dir].limit_abs[chan] - env.monitor[dir].consumed_abs[chan];
endfunction

// One channel runs alone at full rate, then idles past RELEASE_IDLE
task automatic test_throughput_after_burst();
  longint unsigned bytes_start[2];
  longint start;
  bring_up();

  // Burst
  for (int k = 0; k < 800; k++)
    for (int i = 0; i < 2; i++) env.source[i].push(tb_packet::make(8'(BurstChan), 1'b0, 256));
  cycles(2000);
  for (int d = 0; d < 2; d++) bytes_start[d] = env.monitor[d].user_bytes;
  start = tb_cycle;
  cycles(2000);
  for (int d = 0; d < 2; d++)
    $display("burst dir %0d: %0.1f %% of payload from cycle %0d to %0d, chan %0d unused %0d",
             d, 100.0 * real'(env.monitor[d].user_bytes - bytes_start[d]) /
             (real'(PayBytes) * real'(tb_cycle - start)), start, tb_cycle, BurstChan,
             unused_credit(d, BurstChan));
  drain(100000);

  // Idle well past the 1,024-cycle release interval and one round trip
  cycles(2500);
  for (int d = 0; d < 2; d++)
    $display("after idle dir %0d: chan %0d unused %0d, %0d release records", d, BurstChan,
             unused_credit(d, BurstChan), env.monitor[d].releases);

  bulk_throughput("after_burst");
  finish_test();
endtask

// Two consumers of each direction stall and their channels fill
task automatic test_throughput_stalled();
  longint held[2][2], last_total = -1;
  int unsigned flat = 0;
  int unsigned stall_packets;

  // +stall_packets=N changes the backlog of each stalled channel (default 256,
  // 512 cells, of which the receive window takes about 346)
  if (!$value$plusargs("stall_packets=%d", stall_packets)) stall_packets = 256;
  bring_up();

  // Single-beat packets, so that the source never waits inside a packet of a
  // stalled channel
  for (int i = 0; i < 2; i++)
    for (int s = 0; s < 2; s++) begin
      env.sink[i].set_mode(StallChan + s, CR_STALLED);
      for (int k = 0; k < stall_packets; k++)
        env.source[1-i].push(tb_packet::make(8'(StallChan + s), 1'b0, 64));
    end

  // Stalled windows grow by one cell per cell received, so wait until the
  // held count stops moving
  for (int t = 0; t < 40000 / 500 && flat < 4; t++) begin
    longint total = 0;
    cycles(500);
    for (int d = 0; d < 2; d++)
      for (int s = 0; s < 2; s++) total += env.monitor[d].consumed_abs[StallChan+s];
    flat = total == last_total ? flat + 1 : 0;
    last_total = total;
  end
  for (int d = 0; d < 2; d++)
    for (int s = 0; s < 2; s++) begin
      held[d][s] = env.monitor[d].consumed_abs[StallChan+s];
      $display("[%0d] dir %0d chan %0d holds %0d cells, limit %0d", tb_cycle, d, StallChan + s,
               held[d][s], env.monitor[d].limit_abs[StallChan+s]);
      if (held[d][s] < 100 && deferred_failure == "")
        deferred_failure = $sformatf("dir %0d chan %0d holds only %0d cells", d, StallChan + s,
                                     held[d][s]);
    end

  bulk_throughput("stalled");
  for (int i = 0; i < 2; i++) env.sink[i].all_ready();
  finish_test();
endtask

`include "tb_tests_link.svh"
`include "tb_tests_stress.svh"
`include "tb_tests_stats.svh"
`include "tb_tests_rx.svh"
`include "tb_tests_overrun.svh"
`include "tb_tests_reinit.svh"
`include "tb_tests_gaps.svh"
`include "tb_tests_hold.svh"
`include "tb_tests_wedge.svh"
`include "tb_tests_release.svh"

// =============================================================================
// Selection
// =============================================================================

task automatic run_selected();
  case (test_name)
    "bringup":                test_bringup();
    "single_packet":          test_single_packet();
    "random_traffic":         test_random_traffic();
    "mixed_class":            test_mixed_class();
    "wrap":                   test_wrap();
    "pool_exhaust":           test_pool_exhaust();
    "reset_mid_a":            run_reset_mid(0);
    "reset_mid_b":            run_reset_mid(1);
    "reset_stalled":          test_reset_stalled();
    "lane_kill":              test_lane_kill();
    "crc_first":              test_crc_first();
    "crc_wrap":               test_crc_wrap();
    "idle_errors":            test_idle_errors();
    "latency_idle":           test_latency_idle();
    "latency_bulk":           test_latency_bulk();
    "credit_return":          test_credit_return();
    "throughput":             test_throughput();
    "crc_stall":              test_crc_stall();
    "throughput_after_burst": test_throughput_after_burst();
    "throughput_stalled":     test_throughput_stalled();
    "header_errors":          test_header_errors();
    "train_type":             test_train_type();
    "marker_errors":          test_marker_errors();
    "random_errors":          test_random_errors();
    "degrade":                test_degrade();
    "retrain_in_replay":      run_retrain_in_replay(0);
    "retrain_in_replay_lane": run_retrain_in_replay(1);
    "nak_last_credit":        test_nak_last_credit(0);
    "nak_last_credit_repeat": test_nak_last_credit(1);
    "replay_limit":           test_replay_limit();
    "replay_release_stall":   test_replay_release_stall();
    "throughput_one":         test_throughput_one();
    "throughput_x4":          run_throughput_at(4);
    "throughput_x2":          run_throughput_at(2);
    "latency_x4":             run_latency_at(4);
    "latency_x2":             run_latency_at(2);
    "credit_return_x4":       run_credit_return_at(4);
    "credit_return_x2":       run_credit_return_at(2);
    "stress":                 test_stress();
    "stats_compare":          test_stats_compare();
    "err_log_sources":        test_err_log_sources();
    "reg_after_reset":        test_reg_after_reset();
    "drop_burst":             test_drop_burst();
    "reinit_sweep":           test_reinit_sweep();
    "reinit_lane_loss":       test_reinit_lane_loss();
    "seq_loss_exit":          test_seq_loss_exit();
    "overrun_peer":           test_overrun_peer();
    "reinit_stalled_release": test_reinit_stalled_release();
    "quota_change":           test_quota_change();
    "drr_quantum":            test_drr_quantum();
    "long_packets":           test_long_packets();
    "reinit_open_hold":       test_reinit_open_hold();
    "stalled_2":              run_stalled_bulk(2);
    "stalled_8":              run_stalled_bulk(8);
    "stalled_64":             run_stalled_bulk(64);
    "chan_wedge":             run_chan_wedge(255);
    "chan_wedge_192":         run_chan_wedge(192);
    "orphan_tails":           test_orphan_tails();
    "retrain_twice":          test_retrain_twice();
    "release_burst":          test_release_burst();
    "retrain_seen_exchange":  test_retrain_seen_exchange();
    default:                  tb_fail($sformatf("unknown test %s", test_name));
  endcase
endtask

endclass

tb_tests tests = new();

initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("reset_access_delay=%d", reset_access_delay)) reset_access_delay = 0;
  void'($urandom(seed));
  for (int i = 0; i < 2; i++) env.source[i].channels = N;
  if ($test$plusargs("wire_trace")) for (int d = 0; d < 2; d++) env.monitor[d].trace = 1;
  $display("test %s seed %0d", test_name, seed);
  tests.run_selected();
end
