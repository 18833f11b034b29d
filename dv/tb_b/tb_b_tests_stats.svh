// =============================================================================
// tb_b_tests_stats.svh : build B statistics and reset access tests
// =============================================================================

// =============================================================================
// Registers
// =============================================================================

localparam bit [11:0] CtrlAddr       = 12'h008;
localparam bit [11:0] VersionAddr    = 12'h004;
localparam bit [11:0] NakTimerAddr   = 12'h024;
localparam bit [11:0] CountHiAddr    = 12'h098;
localparam bit [11:0] StatSelAddr    = 12'h0C0;
localparam bit [11:0] StatLoAddr     = 12'h0C4;
localparam bit [11:0] StatHiAddr     = 12'h0C8;
localparam bit [11:0] StatClearAddr  = 12'h0CC;
localparam bit [31:0] VersionValue   = 32'h0001_0000;

localparam int unsigned LinkCounters = 18;
localparam int unsigned StatCounterN = 5;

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

// =============================================================================
// Register access
// =============================================================================

function automatic bit [11:0] stat_count_addr(int unsigned index);
  return index < 16 ? RegCount + 12'(4 * index) : 12'h0A0 + 12'(4 * (index - 16));
endfunction

// Counters of each top, section 2.4 of the interface specification
function automatic bit stat_has_counter(int unsigned inst, int unsigned index);
  if (index inside {0, 1, 6, 7, 8, 12}) return inst == InstTx;
  if (index inside {2, 4, 5, 10, 11, 16}) return inst == InstRx;
  return 1;
endfunction

function automatic bit stat_has_channel_counter(int unsigned inst, int unsigned counter);
  return counter < 2 ? inst == InstTx : inst == InstRx;
endfunction

task automatic stat_read_link(int unsigned inst, int unsigned index, output longint unsigned value);
  bit [31:0] low, high;
  apb_read(inst, stat_count_addr(index), low);
  apb_read(inst, CountHiAddr, high);
  if (!(index inside {0, 1, 2, 16}) && high != 0)
    tb_fail($sformatf("inst %0d COUNT_HI reads %h after 32-bit counter %0d", inst, high, index));
  value = {high[15:0], low};
endtask

task automatic stat_check_absent_link(int unsigned inst, int unsigned index);
  tb_apb_req r = env.apb[inst].post(0, stat_count_addr(index));
  apb_wait(r);
  if (!r.err || r.rdata != 0)
    tb_fail($sformatf("inst %0d COUNT[%0d], absent at this top: err %0d data %h", inst, index,
                      r.err, r.rdata));
endtask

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

// A counter that the top lacks answers as a COUNTER of 5 to 7
task automatic stat_check_absent_channel(int unsigned inst, int unsigned counter);
  tb_apb_req sel, low;
  sel = env.apb[inst].post(1, StatSelAddr, {21'd0, 3'(counter), 8'd1});
  low = env.apb[inst].post(0, StatLoAddr);
  apb_wait(low);
  if (sel.err || !low.err || low.rdata != 0 || low.end_cycle - low.start_cycle != 2)
    tb_fail($sformatf("inst %0d STAT_LO of COUNTER %0d: err %0d data %h in %0d cycles", inst,
                      counter, low.err, low.rdata, low.end_cycle - low.start_cycle));
endtask

task automatic stat_clear(int unsigned inst, int chan);
  tb_apb_req r;
  r = env.apb[inst].post(1, StatClearAddr, chan < 0 ? 32'h100 : 32'(chan));
  apb_wait(r);
  if (r.err) tb_fail($sformatf("inst %0d STAT_CLEAR answered PSLVERR", inst));
  if (chan < 0) for (int c = 0; c < 256; c++) stat_model.clear_channel(inst, c, r.end_cycle - 2);
  else stat_model.clear_channel(inst, chan, r.end_cycle - 2);
endtask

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
      stat_check_channel(inst, chan, inst == InstTx ? $urandom % 2 : 2 + $urandom % 3,
                         ($urandom % 4) == 0);
      stat_reads_checked++;
    end
    cycles($urandom % 40);
  end
  stat_reader_done = 1;
endtask

task automatic stat_check_instance(int unsigned inst);
  for (int c = 0; c < 256; c++)
    for (int k = 0; k < StatCounterN; k++)
      if (stat_has_channel_counter(inst, k)) begin
        stat_check_channel(inst, c, k, 0);
        stat_reads_checked++;
      end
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
    if (k >= StatCounterN || !stat_has_channel_counter(InstTx, k)) stat_check_absent_channel(InstTx, k);
    if (k >= StatCounterN || !stat_has_channel_counter(InstRx, k)) stat_check_absent_channel(InstRx, k);
  end
endtask

// =============================================================================
// Link counters
// =============================================================================

task automatic stat_check_link(int unsigned inst, int unsigned index, longint unsigned low,
                               longint unsigned high, string reason);
  longint unsigned value;
  stat_read_link(inst, index, value);
  $display("%s COUNT[%0d] %0d, expected %0d to %0d%s", inst == InstTx ? "mc_top_tx" : "mc_top_rx",
           index, value, low, high, reason == "" ? "" : {" (", reason, ")"});
  if (value < low || value > high)
    tb_fail($sformatf("inst %0d COUNT[%0d] %0d outside %0d to %0d", inst, index, value, low, high));
endtask

// After mc_top_tx, then mc_top_rx, left the active state through LINK_EN with
// no traffic or error pending. Every flit sent reached mc_top_rx before it saw
// the training words.
task automatic stat_check_link_counters(longint unsigned sideband_hits);
  tb_wire_monitor mon = env.monitor[0];
  longint unsigned expected[2][LinkCounters];
  expected[InstTx][0]  = mon.flits;
  expected[InstTx][1]  = mon.data_flits + mon.replayed_flits;
  expected[InstTx][3]  = sideband_hits;
  expected[InstTx][6]  = sb_seen.nak_cycles.size();
  expected[InstTx][7]  = stat_go_backs;
  expected[InstRx][2]  = mon.flits;
  expected[InstRx][3]  = env.lane[0].random_errors;
  expected[InstRx][5]  = sb_sent.nak_cycles.size();
  expected[InstRx][16] = mon.data_flits;
  for (int i = 0; i < 2; i++) begin
    expected[i][9]  = i == InstRx;
    expected[i][14] = 1;
    expected[i][15] = 1;
  end
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < LinkCounters; k++) begin
      if (!stat_has_counter(i, k)) stat_check_absent_link(i, k);
      else if (i == InstRx && k == 4)
        stat_check_link(i, k, 0, 1024 * env.lane[0].random_errors,
                        "gaps behind a bad flit depend on pipeline timing");
      else stat_check_link(i, k, expected[i][k], expected[i][k], "");
    end
endtask

// =============================================================================
// stats_compare
// =============================================================================

task automatic test_stats_compare();
  bit [31:0] value;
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
  env.lane[0].error_interval = 0;
  sb_errors.frame_pct = 0;
  drain(400000);
  stat_reader_stop = 1;
  while (!stat_reader_done) cycles(1);
  sideband_hits = sb_errors.frames_hit;
  $display("[%0d] %0d reads during traffic, %0d lane bit errors, %0d sideband frames hit",
           tb_cycle, stat_reads_checked, env.lane[0].random_errors, sideband_hits);
  if (env.lane[0].random_errors < 5 || sideband_hits < 5) tb_fail("too few errors applied");
  cycles(2000);

  // Widths of each top's own direction, then both tops stopped
  apb_read(InstTx, RegStatus, value);
  if (value[2:0] != StateActive || value[5:4] != WidthX8)
    tb_fail($sformatf("mc_top_tx STATUS %h", value));
  apb_read(InstRx, RegStatus, value);
  if (value[2:0] != StateActive || value[7:6] != WidthX8)
    tb_fail($sformatf("mc_top_rx STATUS %h", value));
  apb_write(InstTx, CtrlAddr, 0);
  start = tb_cycle;
  do begin
    if (tb_cycle - start > 5000) tb_fail("mc_top_rx still active after mc_top_tx left the link");
    apb_read(InstRx, RegStatus, value);
  end while (value[2:0] == StateActive);
  cycles(400);
  apb_write(InstRx, CtrlAddr, 0);
  cycles(400);
  if (env.monitor[0].active) tb_fail("flits still flow with LINK_EN low");
  stat_check_link_counters(sideband_hits);

  stat_check_all_channels();
  $display("%0d channel counter reads checked, %0d input beats, %0d output beats, %0d go-backs",
           stat_reads_checked, stat_model.beat_count(InstTx, 0), stat_model.beat_count(InstRx, 1),
           stat_go_backs);

  // The link comes back and carries traffic
  apb_write(InstTx, CtrlAddr, 1);
  apb_write(InstRx, CtrlAddr, 1);
  start = env.monitor[0].activations;
  while (env.monitor[0].activations == start) cycles(8);
  wait_link_up(200000);
  send_random(20, 0, 256, 1, 300, 20);
  finish_test();
endtask

// =============================================================================
// reg_after_reset
// =============================================================================

// Every domain of both tops reset, and two reads queued on each top so that
// the first has its setup phase in the first cycle after rst_n rises
task automatic stat_reset_and_read(bit [11:0] first_addr[2], bit [31:0] first_value[2],
                                   bit [11:0] second_addr[2], bit [31:0] second_value[2]);
  tb_apb_req first[2], second[2];
  env.rst_n[InstTx] = 0;
  env.rst_n[InstRx] = 0;
  sb_rst_n    = 1'b0;
  sb_rx_rst_n = 1'b0;
  env.monitor[0].expect_init = 1;
  env.lane[0].restart_lock(tb_cycle);
  cycles(20);
  sb_rst_n    = 1'b1;
  sb_rx_rst_n = 1'b1;
  for (int i = 0; i < 2; i++) begin
    env.rst_n[i] = 1;
    first[i]  = env.apb[i].post(0, first_addr[i]);
    second[i] = env.apb[i].post(0, second_addr[i]);
  end
  cycles(1);
  for (int i = 0; i < 2; i++)
    if (!env.apb[i].psel || env.apb[i].penable || !rst_n[i])
      tb_fail($sformatf("inst %0d: read not in its setup phase in the first cycle after reset", i));
  for (int i = 0; i < 2; i++) begin
    apb_wait(second[i]);
    $display("inst %0d: read of %h after reset returned %h in %0d cycles", i, first_addr[i],
             first[i].rdata, first[i].end_cycle - first[i].start_cycle);
    if (first[i].err || first[i].rdata != first_value[i])
      tb_fail($sformatf("inst %0d: first read of %h after reset returned %h err %0d, expected %h", i,
                        first_addr[i], first[i].rdata, first[i].err, first_value[i]));
    if (second[i].err || second[i].rdata != second_value[i])
      tb_fail($sformatf("inst %0d: read of %h after reset returned %h err %0d, expected %h", i,
                        second_addr[i], second[i].rdata, second[i].err, second_value[i]));
  end
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

// Each top's own timer register, REPLAY_TIMER at mc_top_tx and NAK_TIMER at
// mc_top_rx, set away from its reset value
task automatic stat_set_timers();
  apb_write(InstTx, RegReplayTimer, 32'h1234);
  apb_write(InstRx, NakTimerAddr, 32'h0321);
endtask

task automatic test_reg_after_reset();
  bring_up();
  stat_set_timers();
  stat_reset_and_read('{RegId, RegId}, '{IdValue, IdValue}, '{RegReplayTimer, NakTimerAddr},
                      '{32'd640, 32'd512});
  stat_set_timers();
  stat_reset_and_read('{RegReplayTimer, NakTimerAddr}, '{32'd640, 32'd512},
                      '{VersionAddr, VersionAddr}, '{VersionValue, VersionValue});
  apb_write(InstTx, CtrlAddr, 0);
  apb_write(InstRx, CtrlAddr, 0);
  stat_reset_and_read('{CtrlAddr, CtrlAddr}, '{32'h1, 32'h1}, '{RegId, RegId},
                      '{IdValue, IdValue});
  send_random(40, 0, 16, 1, 600, 20);
  finish_test();
endtask
