// =============================================================================
// tb_tests_b_list.svh : build B test bodies
// =============================================================================

// =============================================================================
// Bring-up and traffic
// =============================================================================

task automatic test_bringup();
  bit [31:0] value;
  longint unsigned gaps_at_start, bad_at_start, normal_at_start;
  bring_up();
  report_sideband_clock();
  for (int i = 0; i < 2; i++) begin
    apb_read(i, RegId, value);
    if (value != IdValue) tb_fail($sformatf("inst %0d ID %h", i, value));
  end

  // Each top reports only its own direction
  apb_read(InstTx, RegStatus, value);
  if (value[2:0] != StateActive || value[5:4] != WidthX8 || value[7:6] != 0)
    tb_fail($sformatf(
            "mc_top_tx STATUS %h: state %0d tx width %0d rx width %0d",
            value,
            value[2:0],
            value[5:4],
            value[7:6]
            ));
  apb_read(InstRx, RegStatus, value);
  if (value[2:0] != StateActive || value[5:4] != 0 || value[7:6] != WidthX8)
    tb_fail($sformatf(
            "mc_top_rx STATUS %h: state %0d tx width %0d rx width %0d",
            value,
            value[2:0],
            value[5:4],
            value[7:6]
            ));

  // Idle link: idle flits forward, back-to-back good frames back
  gaps_at_start   = sb_sent.gap_edges;
  bad_at_start    = sb_seen.bad_crc + sb_seen.bad_type + sb_seen.cut;
  normal_at_start = sb_seen.normal;
  cycles(3000);
  if (env.monitor[0].idle_flits < 3000 || env.monitor[0].data_flits != 0)
    tb_fail($sformatf(
            "%0d idle and %0d data flits on an idle link",
            env.monitor[0].idle_flits,
            env.monitor[0].data_flits
            ));
  if (env.monitor[0].activations != 1) tb_fail("forward link left the active state");
  if (sb_sent.gap_edges != gaps_at_start) tb_fail("gap between sideband frames on an idle link");
  if (sb_seen.bad_crc + sb_seen.bad_type + sb_seen.cut != bad_at_start)
    tb_fail("bad sideband frame on a clean wire");
  // 3,000 cycles are 9 us, or 140.6 frames of 64 ns
  if (sb_seen.normal - normal_at_start < 139 || sb_seen.normal - normal_at_start > 142)
    tb_fail($sformatf("%0d normal frames in 3,000 cycles", sb_seen.normal - normal_at_start));
  check_count(InstTx, EvCrcErr, 0, "sideband crc_err");
  check_count(InstTx, EvRetrain, 0, "retrain");
  check_count(InstRx, EvRetrain, 0, "retrain");

  // One packet each class
  env.source[0].push(tb_packet::make(8'd3, 1'b0, 100));
  env.source[0].push(tb_packet::make(8'd250, 1'b1, 64));
  drain(20000);
  if (env.model.delivered[0] != 2) tb_fail("two packets were not delivered");
  finish_test();
endtask

task automatic test_random_traffic();
  sideband_clock_from_seed();
  env.lane[0].randomize_skew(12);
  env.lane[0].gap_pct = 2;
  env.lane[0].reverse_lanes();
  bring_up();
  report_sideband_clock();

  // Backpressure of every kind
  env.source[0].gap_pct = 10;
  env.sink[1].ready_pct = 70;
  for (int c = 0; c < 4; c++) env.sink[1].set_mode(40 + c, CR_RANDOM);
  env.sink[1].set_mode(50, CR_STALLED);
  env.sink[1].set_mode(51, CR_STALLED);
  for (int k = 0; k < 200; k++) begin
    tb_packet p = new();
    if (!p.randomize() with {chan inside {[40 : 63]};}) tb_fail("packet randomization failed");
    env.source[0].push(p);
  end
  send_random(400, 40, 24, 1, 1024, 20);
  cycles(20000);

  // Stalled consumers resume
  env.sink[1].set_mode(50, CR_READY);
  env.sink[1].set_mode(51, CR_READY);
  drain(200000);
  env.sink[1].all_ready();
  env.sink[1].ready_pct = 100;
  if (sb_seen.acks_checked < 100) tb_fail("too few acknowledges checked");
  finish_test();
endtask

// =============================================================================
// Targets
// =============================================================================

task automatic test_latency_idle();
  longint tx_lat, rx_lat, tx_max = 0, rx_max = 0;
  int     tx_markers, rx_markers;
  bring_up();
  for (int k = 0; k < 6; k++) begin
    latency_sample(8'(5 + k), tx_lat, rx_lat, tx_markers, rx_markers);
    if (tx_lat - tx_markers > tx_max) tx_max = tx_lat - tx_markers;
    if (rx_lat - rx_markers > rx_max) rx_max = rx_lat - rx_markers;
    cycles(300);
  end
  measure("b_tx_latency_tvalid_to_last_lane_word", real'(tx_max), "cycles", 8.0, 1);
  measure("b_rx_latency_first_lane_word_to_tlast", real'(rx_max), "cycles", 12.0, 1);
  finish_test();
endtask

function automatic bit column_is_data(bit [FlitW-1:0] column, bit [SeqW-1:0] seq);
  mc_link_hdr_t hdr = mc_link_hdr_t'(column[63:0]);
  return hdr.ftype == FT_DATA && hdr.seq == seq;
endfunction

// Corrupts one data flit of a steady stream. The stall runs from the bad copy
// on phy_rx_data of mc_top_rx to the replayed copy there. Build B's round trip
// is the lane delay, the sideband wire and the acknowledge path.
task automatic crc_stall_once(output longint stall, output longint nak_path,
                              output longint replay_start, output longint first_at_rx);
  bit [SeqW-1:0] target;
  longint tx_first = -1, tx_replay = -1, rx_first = -1, rx_replay = -1, nak_seen = -1;
  int unsigned naks_before = sb_seen.nak_cycles.size();
  target = SeqW'(env.monitor[0].next_seq + 16);
  env.lane[0].word_min = 1;
  env.lane[0].corrupt_seq = int'(target);
  for (int t = 0; t < 4000 && rx_replay < 0; t++) begin
    cycles(1);
    if (phy_tx_valid && phy_tx_ready && column_is_data(phy_tx_data, target)) begin
      if (tx_first < 0) tx_first = tb_cycle;
      else if (tx_replay < 0) tx_replay = tb_cycle;
    end
    if (&phy_rx_valid && column_is_data(phy_rx_data, target)) begin
      if (rx_first < 0) rx_first = tb_cycle;
      else if (rx_replay < 0) rx_replay = tb_cycle;
    end
    if (nak_seen < 0 && sb_seen.nak_cycles.size() > naks_before) nak_seen = sb_seen.nak_cycles[$];
  end
  if (rx_replay < 0 || nak_seen < 0 || tx_replay < 0)
    tb_fail($sformatf(
            "replay of flit %0d not seen: tx %0d/%0d, rx %0d/%0d, NAK %0d",
            target,
            tx_first,
            tx_replay,
            rx_first,
            rx_replay,
            nak_seen
            ));
  $display("flit %0d: tx %0d, rx %0d, NAK at mc_top_tx %0d, replay tx %0d, rx %0d", target,
           tx_first, rx_first, nak_seen, tx_replay, rx_replay);
  stall        = rx_replay - rx_first;
  nak_path     = nak_seen - rx_first;
  replay_start = tx_replay - nak_seen;
  first_at_rx  = rx_first;
endtask

task automatic test_crc_stall();
  longint stall, nak_path, replay_start, rx_first, round_trip, ack_path;
  int unsigned lag_from;
  sideband_clock_from_seed();
  bring_up();
  report_sideband_clock();
  send_bulk(900, 64, 32, 256);
  cycles(2000);
  lag_from = sb_seen.ack_lags.size();
  cycles(1000);
  ack_path = sb_seen.max_ack_lag(lag_from);
  crc_stall_once(stall, nak_path, replay_start, rx_first);
  round_trip = env.lane[0].delay + ack_path;
  $display(
      "build B round trip: lane delay %0d, acknowledge path with %0d cycles of sideband wire %0d",
      env.lane[0].delay, sb_wire_cycles(), ack_path);
  $display("stall parts: NAK path %0d, replay start %0d, lane delay %0d", nak_path, replay_start,
           env.lane[0].delay);
  measure("b_corrupted_flit_stall", real'(stall), "cycles", real'(round_trip + 32), 1);
  measure("b_corrupted_flit_stall_vs_chapter", real'(stall), "cycles",
          real'(env.lane[0].delay + sb_wire_cycles() + 102), 1);
  check_count(InstTx, EvNakRx, 1, "nak_rx");
  check_count(InstTx, EvReplay, 1, "replay");
  finish_test();
endtask

// Acknowledge, NAK and credit return times at the ports. Each runs from an
// event at mc_top_rx to the end of the frame that carries it at the pins of
// mc_top_tx, so the crossing into the core of mc_top_tx is not included.
task automatic test_return_times();
  longint stall, nak_path, replay_start, rx_first, nak_max = 0, ack_max, credit_max = 0;
  int unsigned lag_from;
  sideband_clock_from_seed();
  sb_wire_ps = 0;
  bring_up();
  report_sideband_clock();

  // Acknowledge under a steady stream
  send_bulk(1500, 64, 32, 256);
  cycles(1500);
  lag_from = sb_seen.ack_lags.size();
  for (int t = 0; t < 40 && sb_seen.ack_lags.size() - lag_from < 500; t++) cycles(500);
  ack_max = sb_seen.max_ack_lag(lag_from);
  if (sb_seen.ack_lags.size() - lag_from < 500) tb_fail("too few acknowledge samples");

  // NAK of a corrupted flit, four times
  for (int k = 0; k < 4; k++) begin
    crc_stall_once(stall, nak_path, replay_start, rx_first);
    if (nak_path > nak_max) nak_max = nak_path;
    cycles(800);
  end
  drain(100000);

  // Credit return with 8 channels pending
  for (int round = 0; round < 4; round++) begin
    int unsigned first = 10 + 8 * round;
    for (int c = first; c < first + 8; c++) begin
      env.sink[1].set_mode(c, CR_STALLED);
      env.source[0].push(tb_packet::make(8'(c), 1'b0, 64));
    end
    cycles(1500);
    for (int c = first; c < first + 8; c++) begin
      env.sink[1].watch[c] = 1;
      env.sink[1].watch_base_cells[c] = env.sink[1].cells_freed[c];
      env.sink[1].watch_base_limit[c] = env.monitor[0].limit_abs[c];
    end
    env.sink[1].credit_wire = env.monitor[0];
    for (int c = first; c < first + 8; c++) env.sink[1].set_mode(c, CR_READY);
    cycles(1500);
    for (int c = first; c < first + 8; c++) env.sink[1].watch[c] = 0;
    if (env.monitor[0].watches.size() != 0)
      tb_fail($sformatf("%0d freed cells never reached a frame", env.monitor[0].watches.size()));
  end
  foreach (env.monitor[0].credit_samples[i])
    if (env.monitor[0].credit_samples[i] > credit_max)
      credit_max = env.monitor[0].credit_samples[i];
  if (env.monitor[0].credit_samples.size() < 32) tb_fail("too few credit return samples");
  $display("%0d acknowledge, 4 NAK and %0d credit return samples",
           sb_seen.ack_lags.size() - lag_from, env.monitor[0].credit_samples.size());
  measure("b_ack_lane_word_to_frame_at_tx_pins", real'(ack_max), "cycles", 76.0, 1);
  measure("b_nak_bad_lane_word_to_frame_at_tx_pins", real'(nak_max), "cycles", 76.0, 1);
  measure("b_credit_freed_cell_to_frame_at_tx_pins", real'(credit_max), "cycles", 181.0, 1);
  finish_test();
endtask

// =============================================================================
// Window and acknowledge crossing
// =============================================================================

// Credit is built up on two channels, then every frame is corrupted so that
// no acknowledge arrives, every other channel sends into its reservation,
// and the 511th flit of the window is lost. The idle
// flit after it must draw a NAK long before any replay timer.
task automatic test_window_full();
  longint acked_abs, lost_abs, lost_cycle, nak_cycle = -1;
  bit [SeqW-1:0] lost_seq;
  int unsigned naks_before;
  sb_wire_ps = 0;
  bring_up();
  apb_write(InstTx, RegReplayTimer, 32'hFFFF);
  send_bulk(3000, 30, 2, 1024);
  cycles(8000);
  if (env.source[0].pending_count < 1000) tb_fail("load ran out before the window test");

  // No acknowledge from here on
  sb_errors.all_frames = 1;
  cycles(100);
  acked_abs = env.monitor[0].acked_abs;
  lost_abs  = acked_abs + CFG_B.replay_window - 1;
  lost_seq  = SeqW'(env.monitor[0].next_seq - SeqW'(env.monitor[0].next_abs - lost_abs));
  if (lost_abs < env.monitor[0].next_abs) tb_fail("window already past the target flit");

  // The reservations of the idle channels add about 1,000 cells of credit
  for (int c = 0; c < 256; c++)
    if (c != 30 && c != 31) env.source[0].push_urgent(tb_packet::make(8'(c), 1'b0, 120));
  env.lane[0].word_min = 1;
  env.lane[0].corrupt_seq = int'(lost_seq);
  $display("[%0d] acknowledged up to %0d, losing flit %0d (sequence %0d)", tb_cycle, acked_abs,
           lost_abs, lost_seq);
  for (int t = 0; t < 20000 && env.lane[0].corrupt_done == 0; t++) begin
    cycles(1);
    if (t % 50 == 0)
      $display(
          "[%0d] %0d flits outstanding, frames good %0d bad %0d",
          tb_cycle,
          env.monitor[0].next_abs - acked_abs,
          sb_seen.good,
          sb_seen.bad_crc
      );
  end
  if (env.lane[0].corrupt_done == 0)
    tb_fail(
        $sformatf(
        "window stopped at %0d flits, the 511th was never sent", env.monitor[0].next_abs - acked_abs
        ));
  lost_cycle = env.lane[0].corrupt_cycles[0];

  // The window is full and only idle flits follow. Frames stay corrupted
  // until the lost flit has reached mc_top_rx, because a good frame before
  // that would release flits and open the window again.
  naks_before = sb_sent.nak_cycles.size();
  while (tb_cycle < lost_cycle + env.lane[0].delay + 2) cycles(1);
  if (env.monitor[0].next_abs - acked_abs != CFG_B.replay_window)
    tb_fail($sformatf(
            "%0d flits outstanding, window is %0d",
            env.monitor[0].next_abs - acked_abs,
            CFG_B.replay_window
            ));
  sb_errors.all_frames = 0;
  for (int t = 0; t < 2000 && nak_cycle < 0; t++) begin
    cycles(1);
    if (sb_sent.nak_cycles.size() > naks_before) nak_cycle = sb_sent.nak_cycles[naks_before];
  end
  if (nak_cycle < 0) tb_fail("no NAK frame after the lost last flit of a full window");
  $display("[%0d] NAK frame %0d cycles after the lost flit reached mc_top_rx", nak_cycle,
           nak_cycle - (lost_cycle + env.lane[0].delay));
  measure("b_window_full_nak", real'(nak_cycle - (lost_cycle + env.lane[0].delay)), "cycles",
          76.0 + 2.0 * 21.3, 1);
  drain(200000);
  check_count(InstTx, EvReplay, 1, "replay");
  check_count(InstTx, EvRetrain, 0, "retrain");
  finish_test();
endtask

// The sideband clock runs at the seed's phase and frequency. Every frame's
// acknowledge is checked against the flits that can have reached the
// receiver, and every NAK must start exactly one go-back-N.
task automatic test_ack_crossing();
  bit [31:0] naks, replays;
  case (seed)
    1: begin
      sb_half_ps  = 4000;
      sb_phase_ps = 1;
    end
    2: begin
      sb_half_ps  = 4000;
      sb_phase_ps = 1501;
    end
    3: begin
      sb_half_ps  = 3996;
      sb_phase_ps = 2777;
    end
    4: begin
      sb_half_ps  = 4004;
      sb_phase_ps = 333;
    end
    5: begin
      sb_half_ps  = 4040;
      sb_phase_ps = 100;
    end
    default: sideband_clock_from_seed();
  endcase
  sb_wire_ps = 1000 * (seed % 5);
  bring_up();
  report_sideband_clock();
  for (int k = 0; k < 5; k++) begin
    send_random(300, 0, 64, 1, 600, 10);
    cycles(1000);
    env.lane[0].word_min = 1;
    env.lane[0].corrupt_seq = int'(SeqW'(env.monitor[0].next_seq + 8));
    for (int t = 0; t < 20000 && env.lane[0].corrupt_done <= k; t++) cycles(1);
    if (env.lane[0].corrupt_done <= k)
      tb_fail($sformatf("flit %0d of the test was not corrupted", k));
    cycles(1500);
  end
  drain(200000);
  cycles(500);
  if (env.lane[0].corrupt_done != 5)
    tb_fail($sformatf("%0d flits corrupted, not 5", env.lane[0].corrupt_done));
  read_count(InstTx, EvNakRx, naks);
  read_count(InstTx, EvReplay, replays);
  $display("NAK frames %0d at the pins, nak_rx %0d, replay %0d, acknowledges checked %0d",
           sb_seen.nak_cycles.size(), naks, replays, sb_seen.acks_checked);
  if (sb_seen.nak_cycles.size() != 5 || naks != 5 || replays != 5)
    tb_fail("each corrupted flit must give exactly one NAK frame and one go-back-N");
  if (sb_seen.acks_checked < 500) tb_fail("too few acknowledges checked");
  finish_test();
endtask

// =============================================================================
// Sideband errors at zero credit
// =============================================================================

localparam int unsigned BulkFirst = 64;
localparam int unsigned BulkChans = 32;

// A channel counts as out of credit once it has had a limit, has sent
// records and has less than a two-record burst left
function automatic int unsigned chans_with_credit();
  int unsigned count = 0;
  for (int c = BulkFirst; c < BulkFirst + BulkChans; c++)
  if (!env.monitor[0].sent_valid[c] || env.monitor[0].consumed_abs[c] == 0 ||
        CredW'(env.monitor[0].limit[c] - env.monitor[0].consumed[c]) > 1)
    count++;
  return count;
endfunction

task automatic test_sb_errors_no_credit();
  bit [31:0] crc_errs;
  int unsigned left;
  sideband_clock_from_seed();
  bring_up();
  report_sideband_clock();

  // Every bulk channel runs out of credit behind a stalled consumer
  for (int c = BulkFirst; c < BulkFirst + BulkChans; c++) env.sink[1].set_mode(c, CR_STALLED);
  send_bulk(32 * 20, BulkFirst, BulkChans, 256);
  for (int t = 0; t < 400 && chans_with_credit() != 0; t++) cycles(100);
  left = chans_with_credit();
  if (left != 0) tb_fail($sformatf("%0d bulk channels still hold two or more credits", left));
  $display("[%0d] every bulk channel is below two credits", tb_cycle);

  // A burst of 200 bad frames, with the consumers resuming in the middle
  sb_errors.frames_to_hit = 200;
  cycles(2000);
  for (int c = BulkFirst; c < BulkFirst + BulkChans; c++) env.sink[1].set_mode(c, CR_READY);
  while (sb_errors.frames_to_hit > 0) cycles(16);
  $display("[%0d] burst of %0d bad frames ends", tb_cycle, sb_errors.frames_hit);
  drain(200000);
  read_count(InstTx, EvCrcErr, crc_errs);
  if (crc_errs != sb_errors.frames_hit)
    tb_fail($sformatf(
            "crc_err at mc_top_tx counts %0d, %0d frames were hit", crc_errs, sb_errors.frames_hit
            ));
  check_count(InstTx, EvRetrain, 0, "retrain");
  finish_test();
endtask

// =============================================================================
// Resets
// =============================================================================

// mc_top_rx holds cells behind two stalled consumers and the pool is
// exhausted when mc_top_tx alone is reset. No limit of the old epoch may be
// used, so no record may exceed a new limit and none is dropped.
task automatic test_tx_reset_held();
  tb_apb_req first_apb;
  tb_packet  first_packet;
  bring_up();
  env.sink[1].set_mode(20, CR_STALLED);
  env.sink[1].set_mode(21, CR_STALLED);
  send_bulk(120, 20, 2, 1024);
  send_bulk(300, 64, 32, 256);
  cycles(6000);
  $display("limits of the stalled channels %0d and %0d, consumed %0d and %0d",
           env.monitor[0].limit_abs[20], env.monitor[0].limit_abs[21],
           env.monitor[0].consumed_abs[20], env.monitor[0].consumed_abs[21]);
  reset_core(InstTx, 40, first_apb, first_packet);
  wait_link_up(100000);
  send_bulk(300, 64, 32, 256);
  cycles(3000);
  env.sink[1].set_mode(20, CR_READY);
  env.sink[1].set_mode(21, CR_READY);
  drain(200000);
  check_first_access(first_apb, first_packet);
  finish_test();
endtask

// A sideband reset of mc_top_rx in mid-traffic, with a flit corrupted right
// after it ends. The NAK must not be lost to the reset, or the NAK timer
// recovers it, and no acknowledge may come from the reset state.
task automatic test_rx_sb_reset_crc();
  sideband_clock_from_seed();
  bring_up();
  report_sideband_clock();
  send_random(2000, 0, 32, 1, 1024, 10);
  cycles(2000);
  reset_sideband_rx(6);
  begin
    longint reset_end = tb_cycle;
    env.lane[0].word_min = 1;
    env.lane[0].corrupt_seq = int'(SeqW'(env.monitor[0].next_seq + 2));
    for (int t = 0; t < 100000 && env.lane[0].corrupt_done == 0; t++) cycles(1);
    if (env.lane[0].corrupt_done != 1)
      tb_fail("no data flit sent in 100,000 cycles after the reset");
    $display("second data flit after the reset left %0d cycles after it ended",
             env.lane[0].corrupt_cycles[0] - reset_end);
  end
  drain(200000);
  check_count(InstTx, EvRetrain, 0, "retrain");
  finish_test();
endtask

// Each domain reset alone in mid-traffic: 0 core of mc_top_tx, 1 sideband of
// mc_top_tx, 2 core of mc_top_rx, 3 sideband of mc_top_rx
task automatic run_reset_one(int unsigned domain);
  tb_apb_req first_apb;
  tb_packet first_packet;
  longint unsigned good_before;
  sideband_clock_from_seed();
  env.lane[0].randomize_skew(8);
  bring_up();
  report_sideband_clock();
  env.sink[1].ready_pct = 80;
  send_random(900, 0, 48, 1, 1024, 10);
  cycles(4000 + $urandom % 500);
  good_before = sb_seen.good;
  case (domain)
    0, 2: begin
      reset_core(domain == 0 ? InstTx : InstRx, 30 + $urandom % 20, first_apb, first_packet);
      wait_link_up(100000);
    end
    1: reset_sideband_tx(4 + $urandom % 4);
    default: reset_sideband_rx(4 + $urandom % 4);
  endcase

  // Frames resume after a sideband reset, and the frame right after the
  // reset of mc_top_tx is good at its pins
  if (domain == 1 || domain == 3) begin
    cycles(300);
    if (sb_seen.good == good_before) tb_fail("no good frame after the sideband reset");
  end
  send_random(200, 0, 48, 1, 1024, 10);
  drain(200000);
  if (domain == 0 || domain == 2) check_first_access(first_apb, first_packet);
  else begin
    check_count(InstTx, EvRetrain, 0, "retrain");
    check_count(InstRx, EvRetrain, 0, "retrain");
  end
  finish_test();
endtask
