// =============================================================================
// tb_tests_stress.svh : degraded-width figures, one-channel rate and stress
// =============================================================================

// =============================================================================
// Degraded widths
// =============================================================================

// Lanes lost in both directions prior bring-up: lane 5 leaves seven lanes
// (x4 on 0 to 3), lanes 1, 3, 4, 6 and 7 leave three (x2 on 0 and 2)
function automatic void degrade_from_start(int unsigned width);
  for (int d = 0; d < 2; d++) begin
    if (width == 4) env.lane[d].kill(5);
    if (width == 2) foreach (env.lane[d].killed[n]) if (n inside {1, 3, 4, 6, 7}) env.lane[d].kill(n);
  end
endfunction

function automatic int unsigned width_code_of(int unsigned width);
  return width == 8 ? WidthX8 : width == 4 ? WidthX4 : WidthX2;
endfunction

task automatic bring_up_at(int unsigned width);
  degrade_from_start(width);
  bring_up();
  for (int d = 0; d < 2; d++)
    if (env.monitor[d].used_lanes != width)
      tb_fail($sformatf("dir %0d runs at x%0d, expected x%0d", d, env.monitor[d].used_lanes, width));
  for (int i = 0; i < 2; i++) check_widths(i, width_code_of(width), width_code_of(width));
endtask

// 32 bulk channels of 256-byte packets, as the x8 throughput test, against
// the payload capacity of the width
task automatic run_throughput_at(int unsigned width);
  longint unsigned bytes_start[2];
  longint start;
  int unsigned window = 5000;
  real ratio[2];
  bring_up_at(width);
  for (int k = 0; k < 1800 * width / 8 + 200; k++)
    for (int i = 0; i < 2; i++)
      env.source[i].push(tb_packet::make(8'(BulkFirstChan + k % BulkChans), 1'b0, 256));
  cycles(3000);
  for (int d = 0; d < 2; d++) bytes_start[d] = env.monitor[d].user_bytes;
  start = tb_cycle;
  cycles(window);
  for (int d = 0; d < 2; d++) begin
    if (bulk_pending(d) < BulkChans) tb_fail("offered load ran out in the window");
    ratio[d] = 100.0 * real'(env.monitor[d].user_bytes - bytes_start[d]) * real'(8 / width) /
               (real'(PayBytes) * real'(tb_cycle - start));
  end
  report_figure($sformatf("throughput_x%0d_a_to_b", width), ratio[0], "percent");
  report_figure($sformatf("throughput_x%0d_b_to_a", width), ratio[1], "percent");
  finish_test();
endtask

task automatic run_latency_at(int unsigned width);
  longint tx_lat, rx_lat, tx_max = 0, rx_max = 0;
  bring_up_at(width);
  for (int k = 0; k < 6; k++) begin
    latency_probe(k % 2, 8'(5 + k), tx_lat, rx_lat);
    if (tx_lat > tx_max) tx_max = tx_lat;
    if (rx_lat > rx_max) rx_max = rx_lat;
    cycles(300);
  end
  report_figure($sformatf("tx_latency_x%0d_tvalid_to_last_lane_word", width), real'(tx_max),
                "cycles");
  report_figure($sformatf("rx_latency_x%0d_first_lane_word_to_tlast", width), real'(rx_max),
                "cycles");
  finish_test();
endtask

task automatic run_credit_return_at(int unsigned width);
  longint plain_max, nak_max;
  int unsigned plain_samples;
  bring_up_at(width);
  for (int round = 0; round < 4; round++) credit_round(10 + 8 * round, 0);
  plain_samples = env.monitor[0].credit_samples.size();
  plain_max = max_credit_sample(0);
  credit_round(50, 1);
  nak_max = max_credit_sample(plain_samples);
  if (plain_samples < 32 || env.monitor[0].credit_samples.size() - plain_samples < 8)
    tb_fail("too few credit return samples");
  if (env.lane[1].corrupt_done != 1) tb_fail("no flit corrupted before the last round");
  report_figure($sformatf("credit_return_x%0d_8_pending", width), real'(plain_max), "cycles");
  report_figure($sformatf("credit_return_x%0d_8_pending_after_nak", width), real'(nak_max),
                "cycles");
  finish_test();
endtask

// =============================================================================
// One channel alone
// =============================================================================

task automatic test_throughput_one();
  longint unsigned bytes_start[2];
  longint start;
  int unsigned window = 5000;
  real ratio[2];
  bring_up();
  for (int k = 0; k < 1800; k++)
    for (int i = 0; i < 2; i++) env.source[i].push(tb_packet::make(8'(BurstChan), 1'b0, 256));
  cycles(3000);
  for (int d = 0; d < 2; d++) bytes_start[d] = env.monitor[d].user_bytes;
  start = tb_cycle;
  cycles(window);
  for (int d = 0; d < 2; d++) begin
    if (env.source[d].pending[BurstChan].size() == 0) tb_fail("offered load ran out in the window");
    ratio[d] = 100.0 * real'(env.monitor[d].user_bytes - bytes_start[d]) /
               (real'(PayBytes) * real'(tb_cycle - start));
    $display("dir %0d: chan %0d unused credit %0d cells at the end of the window", d, BurstChan,
             unused_credit(d, BurstChan));
  end
  if (ratio[0] < 92.0 || ratio[1] < 92.0) begin
    $display("MEASURE throughput_one_a_to_b %0.1f percent target 92.0", ratio[0]);
    $display("MEASURE throughput_one_b_to_a %0.1f percent target 92.0", ratio[1]);
    tb_fail($sformatf("one channel reaches %0.1f and %0.1f percent of payload, target 92.0",
                      ratio[0], ratio[1]));
  end
  measure("throughput_one_a_to_b", ratio[0], "percent", 92.0, 0);
  measure("throughput_one_b_to_a", ratio[1], "percent", 92.0, 0);
  finish_test();
endtask

// =============================================================================
// Random stress
// =============================================================================

// Lengths of 1 to 1,024 bytes, mostly short, on every channel
function automatic void send_mixed(int unsigned inst, int unsigned count, int unsigned latency_pct);
  for (int k = 0; k < count; k++) begin
    int unsigned pick = $urandom % 100;
    int unsigned len = pick < 40 ? 1 + $urandom % 64 : pick < 80 ? 65 + $urandom % 192 :
                       257 + $urandom % 768;
    env.source[inst].push(tb_packet::make(8'($urandom), ($urandom % 100) < latency_pct, len));
  end
endfunction

task automatic test_stress();
  int unsigned phases = 8, phase_cycles = 10000;
  int unsigned reset_phase, reset_inst, lane_phase, lane_dir, lane_num;
  int unsigned stalled[2][$];
  int unsigned errors;
  bit did_reset = 0;
  longint prior;
  tb_apb_req first_apb;
  tb_packet first_packet;

  // Link and traffic conditions of this seed
  for (int d = 0; d < 2; d++) begin
    env.lane[d].randomize_skew($urandom % 17);
    env.lane[d].gap_pct = $urandom % 3;
    if ($urandom % 2) env.lane[d].reverse_lanes();
  end
  bring_up();
  // +stress_errors=N sets the mean error interval of both directions
  for (int d = 0; d < 2; d++) env.lane[d].error_interval = 1500 + $urandom % 3000;
  if ($value$plusargs("stress_errors=%d", errors))
    for (int d = 0; d < 2; d++) env.lane[d].error_interval = errors;
  for (int i = 0; i < 2; i++) begin
    env.source[i].gap_pct = $urandom % 20;
    env.sink[i].ready_pct = 60 + $urandom % 41;
    for (int k = 0; k < 8; k++) env.sink[i].set_mode($urandom % 256, CR_RANDOM);
  end
  env.source[$urandom%2].honor_ready = 0;
  reset_phase = 2 + $urandom % 5;
  reset_inst  = $urandom % 2;
  lane_phase  = 1 + $urandom % 4;
  lane_dir    = $urandom % 2;
  lane_num    = $urandom % 8;
  $display("stress: skew %0d/%0d, errors every %0d/%0d columns, lane %0d of dir %0d lost in phase %0d, reset of %0d in phase %0d",
           env.lane[0].skew[0], env.lane[1].skew[0], env.lane[0].error_interval,
           env.lane[1].error_interval, lane_num, lane_dir, lane_phase, reset_inst, reset_phase);

  for (int phase = 0; phase < phases; phase++) begin
    $display("[%0d] stress phase %0d", tb_cycle, phase);

    // Two stalled consumers per side for this phase
    for (int i = 0; i < 2; i++) begin
      foreach (stalled[i][k]) env.sink[i].set_mode(stalled[i][k], CR_READY);
      stalled[i].delete();
      for (int k = 0; k < 2; k++) begin
        int unsigned c = $urandom % 256;
        if (env.sink[i].chan_mode[c] != CR_READY) continue;
        env.sink[i].set_mode(c, CR_STALLED);
        stalled[i].push_back(c);
      end
    end

    // Lane loss, and its repair with a retrain two phases later
    if (phase == lane_phase) begin
      $display("[%0d] stress: lane %0d of dir %0d lost", tb_cycle, lane_num, lane_dir);
      prior = env.monitor[lane_dir].activations;
      env.lane[lane_dir].kill(lane_num);
      wait_relink(lane_dir, prior, 200000);
    end
    if (phase == lane_phase + 2) begin
      $display("[%0d] stress: lane %0d of dir %0d restored, retrain requested", tb_cycle,
               lane_num, lane_dir);
      prior = env.monitor[lane_dir].activations;
      env.lane[lane_dir].restore(lane_num);
      apb_write(lane_dir, RegCtrl, 32'h3);
      wait_relink(lane_dir, prior, 200000);
      if (env.monitor[lane_dir].used_lanes != Lanes)
        tb_fail($sformatf("dir %0d runs at x%0d after the lane came back", lane_dir,
                          env.monitor[lane_dir].used_lanes));
    end

    // Reset of one instance under traffic
    if (phase == reset_phase) begin
      reset_instance(reset_inst, 20 + $urandom % 100, first_apb, first_packet);
      did_reset = 1;
      wait_link_up(200000);
    end

    for (int t = 0; t < phase_cycles; t += 100) begin
      for (int i = 0; i < 2; i++)
        if (env.source[i].pending_count < 100) send_mixed(i, 100 - env.source[i].pending_count, 25);
      cycles(100);
    end
  end

  for (int i = 0; i < 2; i++) begin
    env.sink[i].all_ready();
    env.sink[i].ready_pct = 100;
    env.source[i].gap_pct = 0;
  end
  drain(400000);
  for (int d = 0; d < 2; d++)
    $display("dir %0d: %0d random bit errors, %0d flits replayed, %0d activations", d,
             env.lane[d].random_errors, env.monitor[d].replayed_flits, env.monitor[d].activations);
  if (did_reset) check_first_access(first_apb, first_packet);
  finish_test();
endtask
