// =============================================================================
// tb_tests_release.svh : release records of every channel at once
// =============================================================================

// =============================================================================
// release_burst
// =============================================================================

// Every channel keeps its reservation of 4 cells as unused credit. A floor
// below it makes all 256 channels release together, and because a released
// reserved cell is advertised again, they go on releasing while the floor
// stays low.
localparam int unsigned ReleaseBulkFirst  = 240;
localparam int unsigned ReleaseBulkChans  = 4;
localparam int unsigned ReleaseBulkCount  = 400;
localparam int unsigned ReleaseShortIdle  = 16;
localparam int unsigned ReleaseLowFloor   = 1;
localparam int unsigned ReleaseFloorReset = 16;
localparam int unsigned ReleaseIdleReset  = 1024;
localparam int unsigned ReleaseMinRun     = 32;
localparam int unsigned ReleaseReturnWait = 5000;
localparam int unsigned ReleaseSettleWait = 4000;

// New data flits of each direction by the release records they carry (0, 1,
// 2 or more), the longest run of consecutive data flits that each carry one,
// and the fewest cycles between two such flits
longint unsigned release_payloads[2][3];
longint unsigned release_run[2];
longint unsigned release_run_max[2];
longint          release_double_cycle[2] = '{-1, -1};
longint          release_last_cycle[2] = '{-1, -1};
longint          release_gap_min[2] = '{-1, -1};
bit              release_watch_stop;

// The wire monitor decodes at most one flit per cycle at x8, so the change of
// its counts in a cycle belongs to one flit. An idle flit carries no sequence
// number and leaves a run of data flits going, and a replayed flit ends it.
task automatic watch_release_payloads(int unsigned dirs);
  longint unsigned data_seen[2], releases_seen[2], replayed_seen[2];
  for (int d = 0; d < dirs; d++) begin
    data_seen[d]     = env.monitor[d].data_flits;
    releases_seen[d] = env.monitor[d].releases;
    replayed_seen[d] = env.monitor[d].replayed_flits;
  end
  while (!release_watch_stop) begin
    cycles(1);
    for (int d = 0; d < dirs; d++) begin
      tb_wire_monitor  mon = env.monitor[d];
      longint unsigned new_data = mon.data_flits - data_seen[d];
      longint unsigned new_releases = mon.releases - releases_seen[d];
      if (mon.replayed_flits != replayed_seen[d]) release_run[d] = 0;
      if (new_data > 1) tb_fail($sformatf("dir %0d: %0d data flits in one cycle", d, new_data));
      if (new_data == 0 && new_releases != 0)
        tb_fail($sformatf("dir %0d: release records counted without a data flit", d));
      if (new_data == 1) begin
        release_payloads[d][new_releases > 2 ? 2 : new_releases]++;
        release_run[d] = new_releases == 0 ? 0 : release_run[d] + 1;
        if (release_run[d] > release_run_max[d]) release_run_max[d] = release_run[d];
        if (new_releases != 0) begin
          if (release_last_cycle[d] >= 0 &&
              (release_gap_min[d] < 0 || tb_cycle - release_last_cycle[d] < release_gap_min[d]))
            release_gap_min[d] = tb_cycle - release_last_cycle[d];
          release_last_cycle[d] = tb_cycle;
        end
        if (new_releases > 1 && release_double_cycle[d] < 0) begin
          release_double_cycle[d] = tb_cycle;
          $display("[%0d] dir %0d: %0d release records in one payload", tb_cycle, d,
                   new_releases);
        end
      end
      data_seen[d]     = mon.data_flits;
      releases_seen[d] = mon.releases;
      replayed_seen[d] = mon.replayed_flits;
    end
  end
endtask

// The format allows one release record in a payload, and the stream must
// reach that rate
function automatic void check_release_payloads(int unsigned d);
  $display("dir %0d: data flits with no release %0d, one %0d, two or more %0d, longest run %0d, closest %0d cycles apart",
           d, release_payloads[d][0], release_payloads[d][1], release_payloads[d][2],
           release_run_max[d], release_gap_min[d]);
  if (release_payloads[d][2] != 0)
    defer_fail($sformatf("dir %0d: %0d payloads with more than one release record, the first at cycle %0d",
                         d, release_payloads[d][2], release_double_cycle[d]));
  if (release_run_max[d] < ReleaseMinRun)
    defer_fail($sformatf("dir %0d: longest run of data flits with a release record is %0d, below %0d",
                         d, release_run_max[d], ReleaseMinRun));
endfunction

// Receiver's reservation of one channel
task automatic read_resv(int unsigned inst, int unsigned chan, output bit [31:0] value);
  apb_write(inst, RegChanSel, chan);
  apb_read(inst, RegChanResv, value);
endtask

// No NAK, no replay and no logged error at either end of direction d, which
// runs from instance d to instance 1-d
task automatic check_release_link(int unsigned d);
  int unsigned sender = d;
  int unsigned receiver = 1 - d;
  bit [31:0] value, data_tx, data_rx;
  if (env.monitor[d].replayed_flits != 0)
    defer_fail($sformatf("dir %0d: %0d replayed flits on the wire", d,
                         env.monitor[d].replayed_flits));
  if (env.monitor[1-d].nak_flits != 0)
    defer_fail($sformatf("inst %0d sent %0d NAKs", receiver, env.monitor[1-d].nak_flits));
  read_count(receiver, EvNakTx, value);
  if (value != 0) defer_fail($sformatf("inst %0d nak_tx count %0d", receiver, value));
  read_count(receiver, EvSeqErr, value);
  if (value != 0) defer_fail($sformatf("inst %0d seq_err count %0d", receiver, value));
  read_count(sender, EvNakRx, value);
  if (value != 0) defer_fail($sformatf("inst %0d nak_rx count %0d", sender, value));
  read_count(sender, EvReplay, value);
  if (value != 0) defer_fail($sformatf("inst %0d replay count %0d", sender, value));
  apb_read(receiver, RegIntStatus, value);
  if (value[IntSeqErr] || value[IntCrcErr] || value[IntRecDrop])
    defer_fail($sformatf("inst %0d INT_STATUS %h", receiver, value));
  apb_read(receiver, RegErrLog, value);
  if (value[31]) defer_fail($sformatf("inst %0d ERR_LOG %h", receiver, value));

  // Every data flit sent is accepted once
  read_count(sender, EvDataTx, data_tx);
  read_count(receiver, EvDataRx, data_rx);
  $display("dir %0d: data_tx %0d at inst %0d, data_rx %0d at inst %0d, wire %0d", d, data_tx,
           sender, data_rx, receiver, env.monitor[d].data_flits);
  if (data_tx != data_rx || data_rx != 32'(env.monitor[d].data_flits))
    defer_fail($sformatf("dir %0d: data_tx %0d, data_rx %0d, wire %0d", d, data_tx, data_rx,
                         env.monitor[d].data_flits));
endtask

// With nothing held and no borrowed cell left, a channel's unused credit at
// the sender is the receiver's window, which is then its reservation. The
// last limit the receiver sent must also be the one the sender holds.
task automatic check_release_credit(int unsigned d);
  tb_wire_monitor mon = env.monitor[d];
  int unsigned    mismatches = 0;
  for (int c = 0; c < 256; c++) begin
    bit [31:0] resv;
    longint    unused = unused_credit(d, c);
    read_resv(1 - d, c, resv);
    if (!mon.sent_valid[c] || mon.last_sent[c] != mon.limit[c] || unused != longint'(resv)) begin
      mismatches++;
      if (mismatches <= 8)
        $display("dir %0d chan %0d: limit sent %0d, held %0d, unused credit %0d, reservation %0d",
                 d, c, mon.last_sent[c], mon.limit[c], unused, resv);
    end
  end
  if (mismatches != 0)
    defer_fail($sformatf("dir %0d: credit of %0d channels differs between sender and receiver", d,
                         mismatches));
endtask

task automatic test_release_burst();
  bring_up();
  for (int i = 0; i < 2; i++) begin
    apb_write(i, RegErrLog, 0);
    apb_write(i, RegIntStatus, IntAll);
  end

  // Every channel holds credit above the low floor
  for (int d = 0; d < 2; d++)
    for (int c = 0; c < 256; c++)
      if (unused_credit(d, c) <= ReleaseLowFloor)
        tb_fail($sformatf("dir %0d chan %0d: %0d unused credits before the release", d, c,
                          unused_credit(d, c)));

  fork
    watch_release_payloads(2);
  join_none

  // Bulk on a few channels, then every idle channel releases at once
  for (int k = 0; k < ReleaseBulkCount; k++)
    for (int i = 0; i < 2; i++)
      env.source[i].push(tb_packet::make(8'(ReleaseBulkFirst + k % ReleaseBulkChans), 1'b0, 256));
  cycles(500);
  for (int i = 0; i < 2; i++) begin
    apb_write(i, ReleaseIdleAddr, ReleaseShortIdle);
    apb_write(i, ReleaseFloorAddr, ReleaseLowFloor);
  end
  $display("[%0d] release floor %0d, idle time %0d", tb_cycle, ReleaseLowFloor, ReleaseShortIdle);
  drain(400000);

  // The bulk channels hand back their borrowed cells, then the floor returns
  cycles(ReleaseReturnWait);
  for (int i = 0; i < 2; i++) begin
    apb_write(i, ReleaseFloorAddr, ReleaseFloorReset);
    apb_write(i, ReleaseIdleAddr, ReleaseIdleReset);
  end
  cycles(ReleaseSettleWait);
  release_watch_stop = 1;
  cycles(2);

  for (int d = 0; d < 2; d++) begin
    $display("dir %0d: %0d release records, %0d NAK flits back, %0d replayed flits", d,
             env.monitor[d].releases, env.monitor[1-d].nak_flits, env.monitor[d].replayed_flits);
    check_release_payloads(d);
    check_release_link(d);
    check_release_credit(d);
  end
  finish_test();
endtask
