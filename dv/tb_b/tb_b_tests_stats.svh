// =============================================================================
// tb_b_tests_stats.svh : build B statistics and reset access tests
// =============================================================================

// =============================================================================
// Port taps
// =============================================================================

// Outputs are taken at the falling edge, as the rest of this testbench takes
// them. A beat seen there is transferred at the next rising edge, which ends
// cycle tb_cycle + 1 in the numbering of the APB driver.
tb_stat_model     stat_model = new();
longint unsigned  stat_flits_seen;
longint unsigned  stat_replayed_seen;
int               stat_last_seq = -1;
longint unsigned  stat_go_backs;

always @(negedge clk) begin
  if (s_tvalid === 1'b1 && s_tready === 1'b1)
    stat_model.input_beat(InstTx, tb_cycle + 1, s_tdest, s_tkeep, s_tlast);
  if (m_tvalid === 1'b1 && m_tready === 1'b1)
    stat_model.output_beat(InstRx, tb_cycle + 1, m_tdest, m_tkeep, m_tlast, m_tuser[1]);
end

// A replayed flit at or behind the last data flit starts a go-back. The
// monitor decoded the flit at the rising edge before.
always @(negedge clk) begin
  tb_wire_monitor mon;
  int unsigned ahead;
  mon = env.monitor[0];
  if (mon.flits != stat_flits_seen && mon.slot_hdr.ftype inside {FT_DATA, FT_DATA_NAK}) begin
    if (mon.replayed_flits != stat_replayed_seen && stat_last_seq >= 0) begin
      ahead = (int'(mon.slot_hdr.seq) - stat_last_seq + 1024) % 1024;
      if (ahead == 0 || ahead >= 512) stat_go_backs++;
    end
    stat_last_seq = mon.slot_hdr.seq;
  end
  stat_flits_seen    = mon.flits;
  stat_replayed_seen = mon.replayed_flits;
end

`include "tb_stat_access.svh"

// =============================================================================
// Registers of each top
// =============================================================================

// Counters of each top, section 2.4 of the interface specification
function automatic bit stat_has_counter(int unsigned inst, int unsigned index);
  if (index inside {EvFlitTx, EvDataTx, EvNakRx, EvReplay, EvReplayLimit, EvTkeepErr})
    return inst == InstTx;
  if (index inside {EvFlitRx, EvSeqErr, EvNakTx, EvRecDrop, EvMarkerErr, EvDataRx})
    return inst == InstRx;
  return 1;
endfunction

function automatic bit stat_has_channel_counter(int unsigned inst, int unsigned counter);
  if (counter >= StatCounterN) return 0;
  return counter < 2 ? inst == InstTx : inst == InstRx;
endfunction

task automatic stat_check_absent_link(int unsigned inst, int unsigned index);
  tb_apb_req r = env.apb[inst].post(0, count_addr(index));
  apb_wait(r);
  if (!r.err || r.rdata != 0)
    tb_fail($sformatf("inst %0d COUNT[%0d], absent at this top: err %0d data %h", inst, index,
                      r.err, r.rdata));
endtask

// Every counter of every channel on both tops, against the beats and the link
// model's packet counts of the one direction
task automatic stat_check_all_channels();
  fork
    stat_check_instance(InstTx);
    stat_check_instance(InstRx);
  join
  for (int c = 0; c < 256; c++) begin
    longint unsigned port_count[StatCounterN], model_count[StatCounterN];
    model_count[0] = env.model.tx_packets[0][c];
    model_count[1] = env.model.tx_bytes[0][c];
    model_count[2] = env.model.rx_packets[0][c];
    model_count[3] = env.model.rx_bytes[0][c];
    model_count[4] = env.model.rx_aborts[0][c];
    for (int k = 0; k < StatCounterN; k++) begin
      port_count[k] = stat_model.total(k < 2 ? InstTx : InstRx, k, c);
      if (port_count[k] != model_count[k])
        tb_fail($sformatf("chan %0d counter %0d: %0d at the ports, link model %0d", c, k,
                          port_count[k], model_count[k]));
    end
  end
  for (int k = 0; k < 8; k++) begin
    if (!stat_has_channel_counter(InstTx, k)) stat_check_bad_counter(InstTx, k);
    if (!stat_has_channel_counter(InstRx, k)) stat_check_bad_counter(InstRx, k);
  end
endtask

// =============================================================================
// Link counters
// =============================================================================

// After mc_top_tx, then mc_top_rx, left the active state through LINK_EN with
// no traffic or error pending. Every flit sent reached mc_top_rx before it saw
// the training words.
task automatic stat_check_link_counters(longint unsigned sideband_hits);
  tb_wire_monitor mon = env.monitor[0];
  stat_bound_t expect_count[2][LinkCounters];
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < LinkCounters; k++) expect_count[i][k] = stat_exact(0);
  expect_count[InstTx][EvFlitTx] = stat_exact(mon.flits);
  expect_count[InstTx][EvDataTx] = stat_exact(mon.data_flits + mon.replayed_flits);
  expect_count[InstTx][EvCrcErr] = stat_exact(sideband_hits);
  expect_count[InstTx][EvNakRx]  = stat_exact(sb_seen.nak_cycles.size());
  expect_count[InstTx][EvReplay] = stat_exact(stat_go_backs);
  expect_count[InstRx][EvFlitRx] = stat_exact(mon.flits);
  expect_count[InstRx][EvCrcErr] = stat_exact(env.lane[0].random_errors);
  expect_count[InstRx][EvSeqErr] = stat_range(0, 1024 * env.lane[0].random_errors,
                                              "gaps behind a bad flit depend on pipeline timing");
  expect_count[InstRx][EvNakTx]  = stat_exact(sb_sent.nak_cycles.size());
  expect_count[InstRx][EvDataRx] = stat_exact(mon.data_flits);
  for (int i = 0; i < 2; i++) begin
    expect_count[i][EvRetrain]  = stat_exact(i == InstRx);
    expect_count[i][EvLinkUp]   = stat_exact(1);
    expect_count[i][EvLinkDown] = stat_exact(1);
  end
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < LinkCounters; k++)
      if (stat_has_counter(i, k)) stat_check_link(i, k, expect_count[i][k]);
      else stat_check_absent_link(i, k);
endtask

// =============================================================================
// stats_compare
// =============================================================================

// Errors that a run must apply, and the cycles it may take beyond its traffic
// phase to reach them
localparam int unsigned MinLaneErrors   = 10;
localparam int unsigned MinSidebandHits = 5;
localparam longint      ErrorRunLimit   = 200000;

task automatic test_stats_compare();
  int unsigned state, tx_width, rx_width;
  longint start;
  longint unsigned sideband_hits;
  env.lane[0].randomize_skew(8);
  env.lane[0].gap_pct = 1;
  env.lane[0].reverse_lanes();
  bring_up();

  // Backpressure, bit errors on the lanes and CRC errors on the sideband
  env.source[0].gap_pct = 5;
  env.sink[1].ready_pct = 75;
  for (int c = 0; c < 4; c++) env.sink[1].set_mode(40 + 50 * c, CR_RANDOM);
  env.sink[1].set_mode(7, CR_STALLED);
  env.sink[1].set_mode(200, CR_STALLED);
  env.lane[0].error_interval = 2000;
  sb_errors.frame_pct = 1;
  send_random(700, 0, 256, 1, 1024, 20);
  send_random(60, 7, 1, 1, 64, 0);
  send_random(60, 200, 1, 1, 64, 0);

  stat_reader_stop = 0;
  fork
    stat_reader(0, 256);
  join_none
  cycles(15000);
  env.sink[1].all_ready();
  cycles(3000);

  // Both error sources stay on until each has reached its minimum, traffic or
  // not, because the hits of a short run vary widely with the seed
  start = tb_cycle;
  while (env.lane[0].random_errors < MinLaneErrors || sb_errors.frames_hit < MinSidebandHits) begin
    if (tb_cycle - start > ErrorRunLimit)
      tb_fail($sformatf("%0d lane bit errors and %0d sideband frames hit after %0d more cycles",
                        env.lane[0].random_errors, sb_errors.frames_hit, ErrorRunLimit));
    cycles(100);
  end
  env.lane[0].error_interval = 0;
  sb_errors.frame_pct = 0;
  drain(400000);
  stat_reader_stop = 1;
  while (!stat_reader_done) cycles(1);
  sideband_hits = sb_errors.frames_hit;
  $display("[%0d] %0d reads during traffic, %0d lane bit errors, %0d sideband frames hit",
           tb_cycle, stat_reads_checked, env.lane[0].random_errors, sideband_hits);
  if (env.lane[0].random_errors < MinLaneErrors || sideband_hits < MinSidebandHits)
    tb_fail("too few errors applied");
  cycles(2000);

  // Widths of each top's own direction, then both tops stopped
  read_status(InstTx, state, tx_width, rx_width);
  if (state != StateActive || tx_width != WidthX8)
    tb_fail($sformatf("mc_top_tx STATE %0d TX_WIDTH %0d", state, tx_width));
  read_status(InstRx, state, tx_width, rx_width);
  if (state != StateActive || rx_width != WidthX8)
    tb_fail($sformatf("mc_top_rx STATE %0d RX_WIDTH %0d", state, rx_width));
  apb_write(InstTx, RegCtrl, 0);
  start = tb_cycle;
  do begin
    if (tb_cycle - start > 5000) tb_fail("mc_top_rx still active after mc_top_tx left the link");
    read_status(InstRx, state, tx_width, rx_width);
  end while (state == StateActive);
  cycles(400);
  apb_write(InstRx, RegCtrl, 0);
  cycles(400);
  if (env.monitor[0].active) tb_fail("flits still flow with LINK_EN low");
  stat_check_link_counters(sideband_hits);

  stat_check_all_channels();
  $display("%0d channel counter reads checked, %0d input beats, %0d output beats, %0d go-backs",
           stat_reads_checked, stat_model.beat_count(InstTx, 0), stat_model.beat_count(InstRx, 1),
           stat_go_backs);

  // The link comes back and carries traffic
  apb_write(InstTx, RegCtrl, 1);
  apb_write(InstRx, RegCtrl, 1);
  start = env.monitor[0].activations;
  while (env.monitor[0].activations == start) cycles(8);
  wait_link_up(200000);
  send_random(20, 0, 256, 1, 300, 20);
  finish_test();
endtask

// =============================================================================
// reg_after_reset
// =============================================================================

// Every domain of both tops reset, then the cores released with two reads
// queued on each top
task automatic stat_reset_and_read(bit [11:0] first_addr[2], bit [31:0] first_value[2],
                                   bit [11:0] second_addr[2], bit [31:0] second_value[2]);
  env.rst_n[InstTx] = 0;
  env.rst_n[InstRx] = 0;
  sb_rst_n    = 1'b0;
  sb_rx_rst_n = 1'b0;
  env.monitor[0].expect_init = 1;
  env.lane[0].restart_lock(tb_cycle);
  cycles(20);
  sb_rst_n    = 1'b1;
  sb_rx_rst_n = 1'b1;
  release_and_read(first_addr, first_value, second_addr, second_value);
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

// Each top's own timer register, REPLAY_TIMER at mc_top_tx and NAK_TIMER at
// mc_top_rx, set away from its reset value
task automatic stat_set_timers();
  apb_write(InstTx, RegReplayTimer, 32'h1234);
  apb_write(InstRx, RegNakTimer, 32'h0321);
endtask

task automatic test_reg_after_reset();
  bring_up();
  stat_set_timers();
  stat_reset_and_read('{RegId, RegId}, '{IdValue, IdValue}, '{RegReplayTimer, RegNakTimer},
                      '{ReplayTimerReset, NakTimerReset});
  stat_set_timers();
  stat_reset_and_read('{RegReplayTimer, RegNakTimer}, '{ReplayTimerReset, NakTimerReset},
                      '{RegVersion, RegVersion}, '{VersionValue, VersionValue});
  apb_write(InstTx, RegCtrl, 0);
  apb_write(InstRx, RegCtrl, 0);
  stat_reset_and_read('{RegCtrl, RegCtrl}, '{CtrlReset, CtrlReset}, '{RegId, RegId},
                      '{IdValue, IdValue});
  send_random(40, 0, 16, 1, 600, 20);
  finish_test();
endtask
