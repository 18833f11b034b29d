// =============================================================================
// tb_b_tests_hold.svh : build B stalled consumers and open packet retrain
// =============================================================================

`include "tb_hold_rule.svh"

// The build B credit loop of 262 cycles (192 of wire and PHY, 70 from the
// take to mc_txcred) plus the 364 cycles between two updates of one of 32
// bulk channels, as the Build B chapter gives them
localparam int unsigned HoldLoopB        = 262 + 364;

// After initialization the calendar sends every new limit within 512 frames
// of 64 ns, so a packet of the ready channel waits at most for that sweep,
// the 70 cycles from the take to mc_txcred, its grant and transmit latency
// (8), the lane delay (96), the abort sweep of at most one cycle per channel
// (256) and the receive latency (12). The sideband wire is added in the test.
localparam int unsigned HoldCalendarB    = (512 * 64000 + 2999) / 3000;
localparam int unsigned HoldBoundB       = HoldCalendarB + 70 + 8 + 96 + 256 + 12;
localparam bit [7:0]    HoldReadyB       = 8'd255;
localparam int unsigned HoldPacketsB     = 16;
localparam int unsigned HoldOpenMinB     = 64;
localparam int unsigned HoldMinLenB      = 40;
localparam int unsigned HoldMaxLenB      = 256;
localparam int unsigned HoldMarginB      = 64;
localparam int unsigned HoldStagingB     = CFG_B.tx_cells - CFG_B.channels * CFG_B.tx_resv_cells - 32;

tb_packet    hold_last[256];
longint      hold_given[256];
longint      hold_base[256];
bit          hold_fault_b;
string       hold_failure_b = "";

// =============================================================================
// Checks and loading
// =============================================================================

function automatic void hold_defer(string msg);
  $display("[%0d] ERROR %s", tb_cycle, msg);
  if (hold_failure_b == "") hold_failure_b = msg;
endfunction

// Records on the lanes never pass the limit that mc_top_rx advertised for
// their channel, while the forward direction is in an epoch
task automatic watch_hold_credit_b();
  tb_wire_monitor mon = env.monitor[0];
  forever begin
    cycles(1);
    if (hold_fault_b || mon.expect_init) continue;
    for (int c = 0; c < 256; c++)
      if (mon.consumed_abs[c] > mon.limit_abs[c]) begin
        hold_defer($sformatf("epoch %0d chan %0d: %0d records sent against a limit of %0d",
                             mon.epoch, c, mon.consumed_abs[c], mon.limit_abs[c]));
        hold_fault_b = 1;
      end
  end
endtask

function automatic longint hold_shared(longint cells);
  return cells > CFG_B.tx_resv_cells ? cells - CFG_B.tx_resv_cells : 0;
endfunction

// A channel below the ready one gets its next packet once the last has left
// on the wire, while the cells given and not sent fit the shared staging
// space, so the source never waits inside a packet that finds no room
function automatic void hold_feed();
  longint staged[256];
  longint shared = 0;
  for (int c = 0; c < 256; c++) begin
    staged[c] = hold_given[c] - (env.monitor[0].consumed_abs[c] - hold_base[c]);
    shared += hold_shared(staged[c]);
  end
  for (int c = 0; c < HoldReadyB; c++) begin
    tb_packet last = hold_last[c];
    if (last == null || last.eop_cycle >= 0) begin
      tb_packet p = tb_packet::make(8'(c), ($urandom % 100) < 10,
                                    HoldMinLenB + $urandom % (HoldMaxLenB - HoldMinLenB + 1));
      longint growth = hold_shared(staged[c] + p.records()) - hold_shared(staged[c]);
      if (shared + growth > HoldStagingB) continue;
      shared += growth;
      env.source[0].push(p);
      hold_last[c] = p;
      hold_given[c] += p.records();
    end
  end
endfunction

function automatic longint hold_records();
  longint total = 0;
  for (int c = 0; c < HoldReadyB; c++) total += env.monitor[0].consumed_abs[c];
  return total;
endfunction

function automatic void hold_withdraw();
  foreach (env.source[0].pending[c]) begin
    env.source[0].pending_count -= env.source[0].pending[c].size();
    env.source[0].pending[c].delete();
  end
endfunction

// =============================================================================
// reinit_open_hold
// =============================================================================

// Every consumer but that of channel 255 is stalled while mc_top_tx fills
// the windows with open packets, and mc_top_tx is then reset, so mc_top_rx
// initializes with its buffer full and must still serve channel 255
task automatic test_reinit_open_hold_b();
  tb_apb_req first_apb;
  tb_packet first_packet;
  longint start, advertised = 0, worst = 0, last_records = -1;
  int unsigned flat = 0;
  int unsigned bound;
  fork
    watch_hold_credit_b();
  join_none
  bring_up();
  bound = HoldBoundB + int'(sb_wire_cycles());

  // Load
  for (int c = 0; c < 256; c++) begin
    hold_last[c]  = null;
    hold_given[c] = 0;
    hold_base[c]  = env.monitor[0].consumed_abs[c];
  end
  for (int c = 0; c < HoldReadyB; c++) env.sink[1].set_mode(c, CR_STALLED);
  start = tb_cycle;
  while (open_on_wire() < HoldOpenMinB || flat < 4) begin
    longint records = hold_records();
    if (tb_cycle - start > 60000)
      tb_fail($sformatf("%0d packets open on the wire after 60000 cycles, expected %0d",
                        open_on_wire(), HoldOpenMinB));
    hold_feed();
    flat = records == last_records ? flat + 1 : 0;
    last_records = records;
    cycles(100);
  end
  for (int c = 0; c < 256; c++) advertised += env.monitor[0].limit_abs[c];
  $display("[%0d] %0d packets open on the wire, %0d records held, %0d cells advertised", tb_cycle,
           open_on_wire(), hold_records(), advertised);
  if (advertised + HoldMarginB < CFG_B.rx_cells)
    tb_fail($sformatf("windows of %0d cells do not fill the %0d cells of the buffer", advertised,
                      CFG_B.rx_cells));

  // Retrain with the buffer full
  hold_withdraw();
  reset_core(InstTx, 20, first_apb, first_packet);
  wait_link_up(200000);

  // One packet of the ready channel at a time, each within its reservation
  for (int k = 0; k < HoldPacketsB; k++) begin
    tb_packet p = tb_packet::make(HoldReadyB, 1'b0, 1 + $urandom % (4 * CellBytes));
    env.source[0].push(p);
    start = tb_cycle;
    while (p.deliver_cycle < 0 && tb_cycle - start <= bound) cycles(1);
    if (p.deliver_cycle < 0)
      tb_fail($sformatf("chan %0d packet %0d of %0d bytes not delivered %0d cycles after cycle %0d (bound %0d): accepted %0d, limit %0d, sent %0d",
                        HoldReadyB, k, p.len, tb_cycle - start, start, bound, p.accept_cycle,
                        env.monitor[0].limit_abs[HoldReadyB], env.monitor[0].consumed_abs[HoldReadyB]));
    if (p.deliver_cycle - start > worst) worst = p.deliver_cycle - start;
  end
  measure("b_reinit_open_hold_ready_delivery", real'(worst), "cycles", real'(bound), 1);

  env.sink[1].all_ready();
  for (int c = 0; c < 256; c++) env.source[0].push(tb_packet::make(8'(c), 1'b0, 1 + $urandom % 64));
  drain(400000);
  check_first_access(first_apb, first_packet);
  if (hold_failure_b != "") tb_fail(hold_failure_b);
  finish_test();
endtask

// =============================================================================
// stalled_2, stalled_8 and stalled_64
// =============================================================================

// Stalled channels from 128 on each get more single-beat packets than the
// receive and staging buffers hold together. Once their windows stop
// growing, 32 bulk channels run 256-byte packets and must reach 90% of the
// payload share that their window allows over the build B credit loop.
task automatic run_stalled_bulk_b(int unsigned stalled);
  longint unsigned bytes_start, records_start;
  longint window_sum = 0, held = 0, last_total = -1, start;
  int unsigned flat = 0, not_ready = 0, samples = 0;
  int unsigned model_window = bulk_window(CFG_B.rx_cells, N, stalled);
  real allowed = window_rate_pct(model_window, HoldLoopB);
  real ratio;
  sb_wire_ps = LongWirePs;
  bring_up();

  // Stalled load
  for (int s = 0; s < stalled; s++) begin
    env.sink[1].set_mode(HoldStallFirst + s, CR_STALLED);
    send_bulk(HoldStallCells / 2, HoldStallFirst + s, 1, HoldStallLen);
  end
  for (int t = 0; t < 40000 / 500 && flat < 4; t++) begin
    longint total = 0;
    cycles(500);
    for (int s = 0; s < stalled; s++) total += env.monitor[0].consumed_abs[HoldStallFirst+s];
    flat = total == last_total ? flat + 1 : 0;
    last_total = total;
  end
  if (flat < 4) tb_fail("stalled windows still growing after 40000 cycles");
  for (int s = 0; s < stalled; s++) held += env.monitor[0].consumed_abs[HoldStallFirst+s];
  $display("[%0d] %0d stalled channels hold %0d cells", tb_cycle, stalled, held);

  // Bulk load and window
  send_bulk(1800, BulkFirst, BulkChans, 256);
  cycles(3000);
  bytes_start   = env.monitor[0].user_bytes;
  records_start = env.monitor[0].records;
  start = tb_cycle;
  while (tb_cycle - start < ShareWindow) begin
    cycles(100);
    samples++;
    for (int c = BulkFirst; c < BulkFirst + BulkChans; c++) begin
      window_sum += env.monitor[0].limit_abs[c] - longint'(env.model.rx_bytes[0][c] / CellBytes);
      if (!tx_chan_ready[c]) not_ready++;
    end
  end
  for (int c = BulkFirst; c < BulkFirst + BulkChans; c++)
    if (env.source[0].pending[c].size() == 0) tb_fail("offered load ran out in the window");
  ratio = 100.0 * real'(env.monitor[0].user_bytes - bytes_start) /
          (real'(PayBytes) * real'(tb_cycle - start));
  $display("bulk: window %0.1f cells (share rule %0d), %0.2f records per cycle, tx_chan_ready low in %0.1f %% of samples",
           real'(window_sum) / samples, model_window,
           real'(env.monitor[0].records - records_start) / real'(tb_cycle - start),
           100.0 * real'(not_ready) / real'(BulkChans * samples));
  $display("stalled_%0d: bulk window %0d cells over a %0d-cycle loop allows %0.1f %% of payload, required %0.1f %%",
           stalled, model_window, HoldLoopB, allowed, HoldRateShare * allowed);
  measure($sformatf("b_stalled_%0d", stalled), ratio, "percent", HoldRateShare * allowed, 0);

  // Packets never taken by the source are dropped before the drain
  hold_withdraw();
  env.sink[1].all_ready();
  finish_test();
endtask
