// =============================================================================
// tb_tests_wedge.svh : staging wedge and orphan tail tests
// =============================================================================

// =============================================================================
// chan_wedge
// =============================================================================

localparam bit [7:0]    WedgeChan       = 8'd200;
localparam int unsigned WedgeFill       = 3;
localparam int unsigned WedgeMinLen     = 64;
localparam int unsigned WedgeMaxLen     = 256;
localparam int unsigned WedgeSettle     = 4000;
localparam int unsigned WedgePackets    = 10;
localparam int unsigned WedgeLen        = 200;

// The served channel is counted on its reservation alone, 4 cells per credit
// loop. Its 70 records then need 18 loops, and the last one still crosses the
// lane (96), the transmit latency (8) and the receive latency (12).
localparam int unsigned WedgeRecords    = WedgePackets * ((WedgeLen + CellBytes - 1) / CellBytes);
localparam int unsigned WedgeBound      = ((WedgeRecords + 3) / 4) * HoldLoopA + 96 + 8 + 12;

function automatic bit wedge_starved(int unsigned chan, int unsigned starved);
  if (chan == WedgeChan) return 0;
  return (chan < WedgeChan ? chan : chan - 1) < starved;
endfunction

// B cuts the reservation and cap of every starved channel before the link
// comes up. The lanes into both tops stay unlocked meanwhile, because
// CHAN_RESV is refused once the link is active.
task automatic wedge_tables(int unsigned starved);
  tb_apb_req writes[$];
  int unsigned lock_delay[2][Lanes];
  for (int d = 0; d < 2; d++)
    for (int n = 0; n < Lanes; n++) begin
      lock_delay[d][n] = env.lane[d].lock_delay[n];
      env.lane[d].lock_delay[n] = 1 << 30;
    end
  reset_both();
  cycles(2);

  writes.push_back(env.apb[1].post(1, RegShareShift, 15));
  for (int c = 0; c < 256; c++) begin
    if (!wedge_starved(c, starved)) continue;
    writes.push_back(env.apb[1].post(1, RegChanSel, c));
    writes.push_back(env.apb[1].post(1, RegChanResv, 0));
    writes.push_back(env.apb[1].post(1, RegChanCap, 0));
  end
  apb_wait(writes[$]);
  foreach (writes[k])
    if (writes[k].err)
      tb_fail($sformatf("B write of %h to %h refused before link-up", writes[k].wdata,
                        writes[k].addr));
  $display("[%0d] B tables written for %0d starved channels", tb_cycle, starved);

  for (int d = 0; d < 2; d++)
    for (int n = 0; n < Lanes; n++) env.lane[d].lock_delay[n] = lock_delay[d][n];
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

// A cut reservation leaves its 4 cells in the window until they are freed
// once. One 4-record packet per starved channel spends them while the share
// is zero, so they return to the pool and the limit stops for good.
task automatic wedge_prime(int unsigned starved, output longint limit[256]);
  for (int c = 0; c < 256; c++)
    if (wedge_starved(c, starved)) env.source[0].push(tb_packet::make(8'(c), 1'b0, 4 * CellBytes));
  drain(100000);
  cycles(600);
  apb_write(1, RegShareShift, 0);
  cycles(600);
  for (int c = 0; c < 256; c++) begin
    limit[c] = env.monitor[0].limit_abs[c];
    if (wedge_starved(c, starved) && limit[c] != env.monitor[0].consumed_abs[c])
      tb_fail($sformatf("starved chan %0d: limit %0d after priming, %0d records sent", c, limit[c],
                        env.monitor[0].consumed_abs[c]));
  end
endtask

task automatic run_chan_wedge(int unsigned starved);
  longint      limit[256];
  tb_packet    served[WedgePackets];
  longint      offered, done_cycle = -1;
  longint      wait_start = -1, wait_max = 0;
  int unsigned wait_chan;
  int unsigned delivered;
  tb_apb_req   first_apb;
  tb_packet    first_packet;

  wedge_tables(starved);
  wedge_prime(starved, limit);

  // Starved load
  env.source[0].interleave      = 1;
  env.source[0].stay_on_channel = 1;
  for (int c = 0; c < 256; c++)
    if (wedge_starved(c, starved))
      for (int k = 0; k < WedgeFill; k++)
        env.source[0].push(tb_packet::make(8'(c), 1'b0,
                                           WedgeMinLen + $urandom % (WedgeMaxLen - WedgeMinLen + 1)));
  cycles(WedgeSettle);
  $display("[%0d] %0d starved channels loaded: %0d bits of tx_chan_ready high, chan %0d ready %0d, s_axis_tready %0d",
           tb_cycle, starved, $countones(tx_chan_ready[0]), WedgeChan, tx_chan_ready[0][WedgeChan],
           s_tready[0]);

  // Served channel
  foreach (served[k]) begin
    served[k] = tb_packet::make(WedgeChan, 1'b0, WedgeLen);
    env.source[0].push(served[k]);
  end
  offered = tb_cycle;
  do begin
    cycles(1);
    if (s_tvalid[0] && !s_tready[0]) begin
      if (wait_start < 0) begin
        wait_start = tb_cycle;
        wait_chan  = s_tdest[0];
      end
      if (tb_cycle - wait_start > wait_max) wait_max = tb_cycle - wait_start;
    end else begin
      wait_start = -1;
    end
    delivered = 0;
    foreach (served[k]) if (served[k].deliver_cycle >= 0) delivered++;
    if (delivered == WedgePackets) done_cycle = tb_cycle;
  end while (done_cycle < 0 && tb_cycle - offered <= WedgeBound);

  if (done_cycle < 0) begin
    int unsigned accepted = 0;
    foreach (served[k]) if (served[k].accept_cycle >= 0) accepted++;
    tb_fail($sformatf("chan %0d: %0d of %0d packets accepted and %0d delivered %0d cycles after the offer (bound %0d); %s",
                      WedgeChan, accepted, WedgePackets, delivered, tb_cycle - offered, WedgeBound,
                      wait_start >= 0 ?
                      $sformatf("a beat of chan %0d has waited at s_axis_tready since cycle %0d",
                                wait_chan, wait_start) : "no beat waiting"));
  end
  $display("[%0d] chan %0d delivered %0d packets in %0d cycles (bound %0d), longest input wait %0d cycles",
           tb_cycle, WedgeChan, WedgePackets, done_cycle - offered, WedgeBound, wait_max);
  report_figure("wedge_served_delivery", real'(done_cycle - offered), "cycles");

  // B gave no credit to a starved channel
  for (int c = 0; c < 256; c++)
    if (wedge_starved(c, starved) && env.monitor[0].limit_abs[c] != limit[c])
      tb_fail($sformatf("starved chan %0d: limit moved from %0d to %0d", c, limit[c],
                        env.monitor[0].limit_abs[c]));

  // A reset of B restores the default tables, so the starved packets drain
  reset_instance(1, 20, first_apb, first_packet);
  wait_link_up(200000);
  drain(400000);
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// =============================================================================
// orphan_tails
// =============================================================================

localparam int unsigned OrphanFirstChan = 10;
localparam int unsigned OrphanChans     = 6;
localparam int unsigned OrphanLen       = 3000;
localparam int unsigned OrphanNew       = 20;
localparam int unsigned OrphanOpenWait  = 120;

// Packets of A open at B when B is reset. Their tails reach B after the
// initialization without SOP and must be discarded at the rate they arrive,
// so B never refuses a good flit for room.
task automatic test_orphan_tails();
  tb_packet    cut[OrphanChans];
  tb_apb_req   first_apb;
  tb_packet    first_packet;
  bit [31:0]   naks_at_a, replays_at_a, value, err_log, status;
  longint      naks_wire, replayed_wire, discards, data_flits, start;
  int unsigned open;
  bring_up();

  // Cut packets
  env.source[0].interleave = 1;
  foreach (cut[k]) begin
    cut[k] = tb_packet::make(8'(OrphanFirstChan + k), 1'b0, OrphanLen);
    env.source[0].push(cut[k]);
  end
  start = tb_cycle;
  do begin
    if (tb_cycle - start > 20000) tb_fail("cut packets never all open on the wire");
    cycles(1);
    open = 0;
    foreach (cut[k]) if (cut[k].sop_sent) open++;
  end while (open < OrphanChans);
  cycles(OrphanOpenWait);
  foreach (cut[k])
    if (cut[k].eop_cycle >= 0) tb_fail($sformatf("chan %0d closed before the reset", cut[k].chan));

  // Reset of B
  read_count(0, EvNakRx, naks_at_a);
  read_count(0, EvReplay, replays_at_a);
  naks_wire     = env.monitor[1].nak_flits;
  replayed_wire = env.monitor[0].replayed_flits;
  discards      = env.monitor[0].tail_discards;
  data_flits    = env.monitor[0].data_flits;
  reset_instance(1, 20, first_apb, first_packet);
  for (int k = 0; k < OrphanNew; k++)
    env.source[0].push(tb_packet::make(8'(OrphanFirstChan + k % OrphanChans), 1'b0,
                                       64 + $urandom % 1985));
  wait_link_up(200000);

  // Every NAK of B is a refusal here
  start = tb_cycle;
  while (env.busy()) begin
    if (tb_cycle - start > 100000) tb_fail("traffic not drained after the reset of B");
    if (env.monitor[1].nak_flits != naks_wire)
      tb_fail($sformatf("B sent a NAK with ack %0d on a clean link, %0d data flits of A and %0d records without SOP since the reset",
                        env.monitor[1].last_ack, env.monitor[0].data_flits - data_flits,
                        env.monitor[0].tail_discards - discards));
    cycles(1);
  end
  cycles(600);
  $display("[%0d] %0d records discarded without SOP, %0d cut packets lost", tb_cycle,
           env.monitor[0].tail_discards - discards, env.model.lost[0]);
  if (env.monitor[0].tail_discards == discards) tb_fail("no record reached B without SOP");

  // Counters and logs
  read_count(0, EvNakRx, value);
  if (value != naks_at_a) tb_fail($sformatf("A nak_rx rose from %0d to %0d", naks_at_a, value));
  read_count(0, EvReplay, value);
  if (value != replays_at_a) tb_fail($sformatf("A replay rose from %0d to %0d", replays_at_a, value));
  if (env.monitor[0].replayed_flits != replayed_wire)
    tb_fail($sformatf("A replayed %0d flits", env.monitor[0].replayed_flits - replayed_wire));
  check_count(1, EvSeqErr, 0, "seq_err");
  check_count(1, EvNakTx, 0, "nak_tx");
  apb_read(1, RegIntStatus, status);
  apb_read(1, RegErrLog, err_log);
  if (status[IntSeqErr]) tb_fail($sformatf("B INT_STATUS %h has SEQ_ERR", status));
  if (err_log[31] && err_log[26:24] == 3'(IntSeqErr))
    tb_fail($sformatf("B ERR_LOG %h holds SEQ_ERR", err_log));
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// =============================================================================
// retrain_twice
// =============================================================================

localparam int unsigned RetrainOffsets[5] = '{13, 20, 30, 40, 50};

// A writes CTRL.RETRAIN, and again a few cycles after B is active once more.
// Each request must cost exactly one retrain on each side.
task automatic test_retrain_twice();
  bit [31:0] count_before[2], count_after[2];
  longint    prior, start;
  bring_up();
  foreach (RetrainOffsets[round]) begin
    send_random(0, 60, 0, 32, 1, 1024, 10);
    send_random(1, 60, 0, 32, 1, 1024, 10);
    cycles(300);
    for (int i = 0; i < 2; i++) read_count(i, EvRetrain, count_before[i]);

    // First request, then B's first flit after it
    prior = env.monitor[1].activations;
    apb_write(0, RegCtrl, 32'h3);
    start = tb_cycle;
    while (env.monitor[1].activations == prior) begin
      if (tb_cycle - start > 200000) tb_fail("B not active again after CTRL.RETRAIN");
      cycles(1);
    end

    // Second request
    cycles(RetrainOffsets[round] - 1);
    $display("[%0d] round %0d: second CTRL.RETRAIN %0d cycles after B went active, A %s", tb_cycle,
             round, RetrainOffsets[round], env.monitor[0].active ? "active" : "not active");
    apb_write(0, RegCtrl, 32'h3);
    cycles(400);
    wait_link_up(200000);
    cycles(2000);

    for (int i = 0; i < 2; i++) begin
      read_count(i, EvRetrain, count_after[i]);
      if (count_after[i] - count_before[i] != 2)
        tb_fail($sformatf("round %0d: inst %0d counted %0d retrains for 2 requests", round, i,
                          count_after[i] - count_before[i]));
    end
  end
  drain(400000);
  finish_test();
endtask
