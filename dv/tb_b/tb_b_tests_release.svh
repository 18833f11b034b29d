// =============================================================================
// tb_b_tests_release.svh : release records of every channel at once
// =============================================================================

// =============================================================================
// release_burst
// =============================================================================

// Every channel keeps its reservation of 4 cells as unused credit. A floor
// below it makes all 256 channels release together, and because a released
// reserved cell is advertised again, they go on releasing while the floor
// stays low. The sideband returns two limits a frame, so the bulk channels
// take longer than in build A to hand back their borrowed cells.
localparam bit [11:0]   RegReleaseFloor    = 12'h038;
localparam int unsigned RelBulkFirst       = 240;
localparam int unsigned RelBulkChans       = 4;
localparam int unsigned RelBulkCount       = 400;
localparam int unsigned RelShortIdle       = 16;
localparam int unsigned RelLowFloor        = 1;
localparam int unsigned RelFloorReset      = 16;
localparam int unsigned RelIdleReset       = 1024;
localparam int unsigned RelMinRun          = 32;
localparam int unsigned RelCalendarTimeout = 20000;
localparam int unsigned RelReturnWait      = 16000;
localparam int unsigned RelSettleWait      = 8000;

// New data flits by the release records they carry (0, 1, 2 or more), the
// longest run of consecutive data flits that each carry one, and the fewest
// cycles between two such flits
longint unsigned rel_payloads[3];
longint unsigned rel_run;
longint unsigned rel_run_max;
longint          rel_double_cycle = -1;
longint          rel_last_cycle = -1;
longint          rel_gap_min = -1;
bit              rel_watch_stop;
string           rel_failure;

function automatic void rel_defer(string msg);
  $display("[%0d] ERROR %s", tb_cycle, msg);
  if (rel_failure == "") rel_failure = msg;
endfunction

// The wire monitor decodes at most one flit per cycle at x8, so the change of
// its counts in a cycle belongs to one flit. An idle flit carries no sequence
// number and leaves a run of data flits going, and a replayed flit ends it.
task automatic rel_watch_payloads();
  tb_wire_monitor  mon = env.monitor[0];
  longint unsigned data_seen = mon.data_flits;
  longint unsigned releases_seen = mon.releases;
  longint unsigned replayed_seen = mon.replayed_flits;
  while (!rel_watch_stop) begin
    longint unsigned new_data, new_releases;
    cycles(1);
    new_data     = mon.data_flits - data_seen;
    new_releases = mon.releases - releases_seen;
    if (mon.replayed_flits != replayed_seen) rel_run = 0;
    if (new_data > 1) tb_fail($sformatf("%0d data flits in one cycle", new_data));
    if (new_data == 0 && new_releases != 0)
      tb_fail("release records counted without a data flit");
    if (new_data == 1) begin
      rel_payloads[new_releases > 2 ? 2 : new_releases]++;
      rel_run = new_releases == 0 ? 0 : rel_run + 1;
      if (rel_run > rel_run_max) rel_run_max = rel_run;
      if (new_releases != 0) begin
        if (rel_last_cycle >= 0 && (rel_gap_min < 0 || tb_cycle - rel_last_cycle < rel_gap_min))
          rel_gap_min = tb_cycle - rel_last_cycle;
        rel_last_cycle = tb_cycle;
      end
      if (new_releases > 1 && rel_double_cycle < 0) begin
        rel_double_cycle = tb_cycle;
        $display("[%0d] %0d release records in one payload", tb_cycle, new_releases);
      end
    end
    data_seen     = mon.data_flits;
    releases_seen = mon.releases;
    replayed_seen = mon.replayed_flits;
  end
endtask

// No NAK, no replay and no logged error at mc_top_rx, and every data flit
// sent is accepted once
task automatic rel_check_link();
  bit [31:0] value, data_tx, data_rx;
  if (env.monitor[0].replayed_flits != 0)
    rel_defer($sformatf("%0d replayed flits on the lanes", env.monitor[0].replayed_flits));
  if (sb_seen.nak_cycles.size() != 0)
    rel_defer($sformatf("%0d NAK frames reached mc_top_tx, the first at cycle %0d",
                        sb_seen.nak_cycles.size(), sb_seen.nak_cycles[0]));
  read_count(InstRx, EvNakTx, value);
  if (value != 0) rel_defer($sformatf("mc_top_rx nak_tx count %0d", value));
  read_count(InstRx, EvSeqErr, value);
  if (value != 0) rel_defer($sformatf("mc_top_rx seq_err count %0d", value));
  read_count(InstTx, EvNakRx, value);
  if (value != 0) rel_defer($sformatf("mc_top_tx nak_rx count %0d", value));
  read_count(InstTx, EvReplay, value);
  if (value != 0) rel_defer($sformatf("mc_top_tx replay count %0d", value));
  apb_read(InstRx, RegIntStatus, value);
  if (value[IntSeqErr] || value[IntCrcErr] || value[IntRecDrop])
    rel_defer($sformatf("mc_top_rx INT_STATUS %h", value));
  apb_read(InstRx, RegErrLog, value);
  if (value[31]) rel_defer($sformatf("mc_top_rx ERR_LOG %h", value));

  read_count(InstTx, EvDataTx, data_tx);
  read_count(InstRx, EvDataRx, data_rx);
  $display("data_tx %0d at mc_top_tx, data_rx %0d at mc_top_rx, wire %0d", data_tx, data_rx,
           env.monitor[0].data_flits);
  if (data_tx != data_rx || data_rx != 32'(env.monitor[0].data_flits))
    rel_defer($sformatf("data_tx %0d, data_rx %0d, wire %0d", data_tx, data_rx,
                        env.monitor[0].data_flits));
endtask

// With nothing held and no borrowed cell left, a channel's unused credit at
// mc_top_tx is its window at mc_top_rx, which is then its reservation. The
// last limit mc_top_rx sent must also be the one mc_top_tx holds.
task automatic rel_check_credit();
  tb_wire_monitor mon = env.monitor[0];
  int unsigned    mismatches = 0;
  for (int c = 0; c < 256; c++) begin
    bit [31:0] resv;
    longint    unused = mon.limit_abs[c] - mon.consumed_abs[c];
    apb_write(InstRx, RegChanSel, c);
    apb_read(InstRx, RegChanResv, resv);
    if (!mon.sent_valid[c] || mon.last_sent[c] != mon.limit[c] ||
        sb_check.adv_limit[c] != mon.limit[c] || unused != longint'(resv)) begin
      mismatches++;
      if (mismatches <= 8)
        $display("chan %0d: limit sent %0d, received %0d, held %0d, unused credit %0d, reservation %0d",
                 c, sb_check.adv_limit[c], mon.last_sent[c], mon.limit[c], unused, resv);
    end
  end
  if (mismatches != 0)
    rel_defer($sformatf("credit of %0d channels differs between mc_top_tx and mc_top_rx",
                        mismatches));
endtask

task automatic test_release_burst_b();
  tb_wire_monitor mon = env.monitor[0];
  int unsigned    short_chans;
  bring_up();
  apb_write(InstRx, RegErrLog, 0);
  apb_write(InstRx, RegIntStatus, IntAll);

  // The first limits of every channel come with the calendar sweep
  for (int t = 0; t < RelCalendarTimeout / 100; t++) begin
    short_chans = 0;
    for (int c = 0; c < 256; c++)
      if (mon.limit_abs[c] - mon.consumed_abs[c] <= RelLowFloor) short_chans++;
    if (short_chans == 0) break;
    cycles(100);
  end
  if (short_chans != 0)
    tb_fail($sformatf("%0d channels hold no credit above the floor after %0d cycles", short_chans,
                      RelCalendarTimeout));

  fork
    rel_watch_payloads();
  join_none

  // Bulk on a few channels, then every idle channel releases at once
  send_bulk(RelBulkCount, RelBulkFirst, RelBulkChans, 256);
  cycles(500);
  apb_write(InstTx, RegReleaseIdle, RelShortIdle);
  apb_write(InstTx, RegReleaseFloor, RelLowFloor);
  $display("[%0d] release floor %0d, idle time %0d", tb_cycle, RelLowFloor, RelShortIdle);
  drain(400000);

  // The bulk channels hand back their borrowed cells, then the floor returns
  cycles(RelReturnWait);
  apb_write(InstTx, RegReleaseFloor, RelFloorReset);
  apb_write(InstTx, RegReleaseIdle, RelIdleReset);
  cycles(RelSettleWait);
  rel_watch_stop = 1;
  cycles(2);

  $display("%0d release records, %0d NAK frames, %0d replayed flits, window sum %0d at mc_top_rx",
           mon.releases, sb_seen.nak_cycles.size(), mon.replayed_flits, sb_check.window_sum);
  $display("data flits with no release %0d, one %0d, two or more %0d, longest run %0d, closest %0d cycles apart",
           rel_payloads[0], rel_payloads[1], rel_payloads[2], rel_run_max, rel_gap_min);
  if (rel_payloads[2] != 0)
    rel_defer($sformatf("%0d payloads with more than one release record, the first at cycle %0d",
                        rel_payloads[2], rel_double_cycle));
  if (rel_run_max < RelMinRun)
    rel_defer($sformatf("longest run of data flits with a release record is %0d, below %0d",
                        rel_run_max, RelMinRun));
  rel_check_link();
  rel_check_credit();
  drain(400000);
  if (rel_failure != "") begin
    env.model.report();
    tb_fail(rel_failure);
  end
  finish_test();
endtask
