// =============================================================================
// tb_tests_b.svh : build B top-level tests, selected by +TEST=<name>
// =============================================================================

`include "tb_regs.svh"

localparam int unsigned InstTx = 0;
localparam int unsigned InstRx = 1;

string test_name;
int unsigned seed;

`include "tb_steps.svh"

// =============================================================================
// Link steps
// =============================================================================

function automatic longint sb_wire_cycles();
  return longint'((sb_wire_ps + 2999) / 3000);
endfunction

// Flits flow forward and good normal frames flow back
task automatic wait_link_up(int unsigned timeout);
  longint start = tb_cycle;
  forever begin
    if (env.monitor[0].active && !env.monitor[0].expect_init &&
        tb_cycle - env.monitor[0].last_flit_cycle < 4 && sb_seen.synced &&
        sb_seen.good_cycles.size() > 0 && tb_cycle - sb_seen.good_cycles[$] < 40 &&
        sb_seen.normal > 0)
      break;
    if (tb_cycle - start > timeout) tb_fail($sformatf("link not active after %0d cycles", timeout));
    cycles(8);
  end
  $display("[%0d] flits flow forward and frames flow back", tb_cycle);
  cycles(64);
endtask

task automatic bring_up();
  void'($value$plusargs("sb_wire_ps=%d", sb_wire_ps));
  env.rst_n[InstTx] = 0;
  env.rst_n[InstRx] = 0;
  sb_rst_n    = 1'b0;
  sb_rx_rst_n = 1'b0;
  env.lane[0].restart_lock(tb_cycle);
  cycles(20);
  env.rst_n[InstTx] = 1;
  env.rst_n[InstRx] = 1;
  sb_rst_n    = 1'b1;
  sb_rx_rst_n = 1'b1;
  wait_link_up(200000);
  cycles(600);
  model_progress();
endtask

// Sideband and wire counts, when traffic does not drain
function automatic void report_wires();
  sb_seen.report();
  $display("wire: flits %0d data %0d replayed %0d records %0d", env.monitor[0].flits,
           env.monitor[0].data_flits, env.monitor[0].replayed_flits, env.monitor[0].records);
endfunction

task automatic finish_test();
  drain(400000);
  cycles(200);
  check_count(InstRx, EvRecDrop, 0, "rec_drop");
  foreach (env.sink[1].open[c])
    if (env.sink[1].open[c]) tb_fail($sformatf("chan %0d: packet left open at the output", c));
  env.model.report();
  sb_sent.report();
  sb_seen.report();
  $display("wire: flits %0d data %0d replayed %0d idle %0d releases %0d wraps %0d",
           env.monitor[0].flits, env.monitor[0].data_flits, env.monitor[0].replayed_flits,
           env.monitor[0].idle_flits, env.monitor[0].releases, env.monitor[0].seq_wraps);
  if (env.model.delivered[0] == 0 && test_name != "bringup") tb_fail("no packet was delivered");
  $display("TEST PASSED %s seed %0d cycles %0d", test_name, seed, tb_cycle);
  $finish;
endtask

// =============================================================================
// Traffic
// =============================================================================

function automatic void send_random(int unsigned count, int unsigned first_chan, int unsigned chans,
                                    int unsigned min_len, int unsigned max_len,
                                    int unsigned latency_pct);
  for (int k = 0; k < count; k++) begin
    bit [7:0] chan = 8'(first_chan + ($urandom % chans));
    int unsigned len = min_len + ($urandom % (max_len - min_len + 1));
    bit cls = ($urandom % 100) < latency_pct;
    env.source[0].push(tb_packet::make(chan, cls, len));
  end
endfunction

function automatic void send_bulk(int unsigned count, int unsigned first_chan, int unsigned chans,
                                  int unsigned len);
  for (int k = 0; k < count; k++)
  env.source[0].push(tb_packet::make(8'(first_chan + k % chans), 1'b0, len));
endfunction

// Sideband clock from the seed: phase, and frequency within 0.5% of 125 MHz
function automatic void sideband_clock_from_seed();
  sb_phase_ps = ($urandom % 8000) + 1;
  case ($urandom % 3)
    0:       sb_half_ps = 4000;
    1:       sb_half_ps = 3980 + $urandom % 20;
    default: sb_half_ps = 4001 + $urandom % 20;
  endcase
endfunction

function automatic void report_sideband_clock();
  $display("sideband clock %0.3f MHz, phase %0d ps, wire %0d ps, forwarded clock %0d ps later",
           1.0e6 / real'(2 * sb_half_ps), sb_phase_ps, sb_wire_ps, SbClockDelayPs);
endfunction

// =============================================================================
// Resets of one domain
// =============================================================================

// Core reset of one top. The APB read, and at mc_top_tx an AXI4-Stream beat,
// are presented in the first cycle after rst_n rises.
task automatic reset_core(int unsigned inst, int unsigned length, output tb_apb_req first_apb,
                          output tb_packet first_packet);
  $display("[%0d] core reset of %s", tb_cycle, inst == InstTx ? "mc_top_tx" : "mc_top_rx");
  env.rst_n[inst] = 0;
  env.monitor[0].expect_init = 1;
  if (inst == InstTx) env.source[0].hold = 1;
  cycles(1);
  // Packets held at mc_top_rx are lost with it, so only a reset of
  // mc_top_tx leaves packets that must still be delivered
  if (inst == InstTx) begin
    env.source[0].abandon();
    env.model.instance_reset(0);
  end else begin
    env.sink[1].reset_state();
    env.model.reset_inst = 1;
  end
  cycles(length);
  env.rst_n[inst] = 1;
  first_packet = null;
  if (inst == InstTx) begin
    bit honor = env.source[0].honor_ready;
    first_packet = tb_packet::make(8'd77, 1'b0, 100);
    env.source[0].push_urgent(first_packet);
    env.source[0].hold = 0;
    env.source[0].honor_ready = 0;
    first_apb = env.apb[inst].post(0, RegId);
    cycles(1);
    env.source[0].honor_ready = honor;
    if (!env.source[0].tvalid)
      tb_fail("AXI4-Stream beat not presented in the first cycle after reset");
  end else begin
    first_apb = env.apb[inst].post(0, RegId);
    cycles(1);
  end
  if (!env.apb[inst].psel) tb_fail("APB read not presented in the first cycle after reset");
endtask

task automatic check_first_access(tb_apb_req first_apb, tb_packet first_packet);
  apb_wait(first_apb);
  if (first_apb.err || first_apb.rdata != IdValue)
    tb_fail($sformatf(
            "first APB read after reset returned %h err %0d", first_apb.rdata, first_apb.err));
  $display("first APB read after reset took %0d cycles",
           first_apb.end_cycle - first_apb.start_cycle);
  if (first_packet != null && first_packet.deliver_cycle < 0)
    tb_fail("packet presented in the first cycle after reset was not delivered");
endtask

// Sideband reset of mc_top_tx, released so that the next rising edge of the
// forwarded clock at its pins opens a frame
task automatic reset_sideband_tx(int unsigned frames);
  $display("[%0d] sideband reset of mc_top_tx", tb_cycle);
  sb_rx_rst_n = 1'b0;
  repeat (frames) @(posedge sb_rx_clk iff sb_rx_sync === 1'b1);
  repeat (7) @(posedge sb_rx_clk);
  @(negedge sb_rx_clk);
  sb_rx_rst_n = 1'b1;
  $display("[%0d] sideband reset of mc_top_tx ends before a frame start", tb_cycle);
endtask

// Sideband reset of mc_top_rx, released just after a falling source edge
task automatic reset_sideband_rx(int unsigned frames);
  $display("[%0d] sideband reset of mc_top_rx", tb_cycle);
  @(posedge sb_clk);
  sb_rst_n = 1'b0;
  repeat (8 * frames) @(posedge sb_clk);
  @(negedge sb_clk);
  sb_rst_n = 1'b1;
  $display("[%0d] sideband reset of mc_top_rx ends", tb_cycle);
endtask

`include "tb_tests_b_list.svh"
`include "tb_b_tests_stats.svh"
`include "tb_b_tests_sbreset.svh"
`include "tb_b_tests_targets.svh"
`include "tb_b_tests_lanes.svh"
`include "tb_b_tests_hold.svh"
`include "tb_b_tests_wedge.svh"
`include "tb_b_tests_release.svh"

// =============================================================================
// Selection
// =============================================================================

initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  env.source[0].channels = N;
  if ($test$plusargs("wire_trace")) env.monitor[0].trace = 1;
  if ($test$plusargs("sb_trace")) sb_seen.trace = 1;
  env.monitor[0].window = CFG_B.replay_window;
  env.lane[0].delay  = 96;
  sb_seen.lane_delay = 96;
  $display("test %s seed %0d", test_name, seed);
  case (test_name)
    "bringup":                   test_bringup();
    "random_traffic":            test_random_traffic();
    "throughput":                test_throughput();
    "latency_idle":              test_latency_idle();
    "latency_bulk":              test_latency_bulk();
    "credit_after_nak":          test_credit_after_nak();
    "throughput_after_burst":    test_throughput_after_burst();
    "throughput_one":            test_throughput_one();
    "throughput_stalled":        test_throughput_stalled();
    "crc_stall":                 test_crc_stall();
    "return_times":              test_return_times();
    "window_full":               test_window_full();
    "ack_crossing":              test_ack_crossing();
    "sb_errors_no_credit":       test_sb_errors_no_credit();
    "tx_reset_held":             test_tx_reset_held();
    "rx_sb_reset_crc":           test_rx_sb_reset_crc();
    "reset_tx_core":             run_reset_one(0);
    "reset_tx_sideband":         run_reset_one(1);
    "reset_rx_core":             run_reset_one(2);
    "reset_rx_sideband":         run_reset_one(3);
    "stats_compare":             test_stats_compare();
    "reg_after_reset":           test_reg_after_reset();
    "sb_reset_no_retrain":       test_sb_reset_no_retrain(0);
    "sb_reset_no_retrain_124m9": test_sb_reset_no_retrain(1);
    "sb_reset_no_retrain_125m1": test_sb_reset_no_retrain(2);
    "lane_loss":                 test_lane_loss();
    "marker_errors":             test_marker_errors();
    "random_errors":             test_random_errors();
    "replay_limit":              test_replay_limit();
    "retrain_in_replay":         run_retrain_in_replay_b(0);
    "retrain_in_replay_lane":    run_retrain_in_replay_b(1);
    "stress":                    test_stress();
    "reinit_open_hold":          test_reinit_open_hold_b();
    "stalled_2":                 run_stalled_bulk_b(2);
    "stalled_8":                 run_stalled_bulk_b(8);
    "stalled_64":                run_stalled_bulk_b(64);
    "chan_wedge":                test_chan_wedge();
    "handshake_loop":            test_handshake_loop();
    "handshake_loop_lock":       test_handshake_loop_lock();
    "orphan_tails":              test_orphan_tails();
    "release_burst":             test_release_burst_b();
    "retrain_seen_exchange":     test_retrain_seen_exchange();
    default:                     tb_fail($sformatf("unknown test %s", test_name));
  endcase
end
