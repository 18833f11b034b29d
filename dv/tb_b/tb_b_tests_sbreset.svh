// =============================================================================
// tb_b_tests_sbreset.svh : repeated sideband resets of mc_top_rx
// =============================================================================

// =============================================================================
// Training frame bodies on the wire
// =============================================================================

tb_sideband_monitor body_watch = new("training bodies on the wire", 0);
longint unsigned    body_frames_seen;
longint unsigned    training_active;
longint unsigned    zero_body_active;
longint unsigned    retrain_frames_active;
longint             first_zero_body_cycle = -1;

// Frames are taken from the wire ahead of any injected error, so only the
// framer of mc_top_rx decides their body
always @(sb_rx_clk) begin
  if (sb_rx_clk !== 1'bx) begin
    body_watch.edge_in(sb_rx_clk, sb_rx_sync === 1'b1, sb_wire_data);
    if (body_watch.frames != body_frames_seen) begin
      body_frames_seen = body_watch.frames;
      check_training_body(body_watch.last_frame);
    end
  end
end

// A good training frame that reaches an active mc_top_tx must be an exchange
// frame with ready set and req clear, or it starts a retrain
function automatic void check_training_body(bit [63:0] frame);
  mc_sb_train_t body;
  if (frame[3:0] != SbTrain || tb_frame_crc(frame[55:0]) != frame[63:56]) return;
  if (!env.monitor[0].active || env.monitor[0].expect_init) return;
  body = mc_sb_train_t'(frame[55:4]);
  training_active++;
  if (frame[55:4] == '0) begin
    zero_body_active++;
    if (first_zero_body_cycle < 0) first_zero_body_cycle = tb_cycle;
    $display("[%0d] training frame with a zero body while mc_top_tx is active", tb_cycle);
  end
  if (body.kind != 2'd1 || !body.ready || body.req) retrain_frames_active++;
endfunction

// =============================================================================
// Test
// =============================================================================

// Sideband clock of the variant: from the seed, or 124.9 and 125.1 MHz
function automatic void sb_reset_clock(int unsigned variant);
  case (variant)
    1: begin
      sb_half_ps  = 4003;
      sb_phase_ps = 1 + $urandom % 8000;
    end
    2: begin
      sb_half_ps  = 3997;
      sb_phase_ps = 1 + $urandom % 8000;
    end
    default: sideband_clock_from_seed();
  endcase
endfunction

// sb_rst_n of mc_top_rx is pulsed many times in mid-traffic. Each pulse is
// 1 to 20 sideband cycles long and both of its edges fall at a random offset
// from a rising sideband edge, so they sweep the phase against the core clock.
task automatic test_sb_reset_no_retrain(int unsigned variant);
  localparam int unsigned Resets = 40;
  bit [31:0] retrain_before, retrain_after, value;
  int unsigned retrain_resets = 0;
  int unsigned lengths_seen = 0;
  longint unsigned normal_at_end, wait_start;

  sb_reset_clock(variant);
  bring_up();
  report_sideband_clock();
  env.sink[1].ready_pct = 90;
  send_random(600, 0, 64, 1, 1024, 10);
  cycles(3000);
  read_count(InstTx, EvRetrain, retrain_before);
  if (retrain_before != 0) tb_fail($sformatf("%0d retrains before the first reset", retrain_before));

  for (int k = 0; k < Resets; k++) begin
    int unsigned length = 1 + $urandom % 20;
    int unsigned assert_ps = $urandom % (2 * sb_half_ps);
    int unsigned release_ps = $urandom % (2 * sb_half_ps);

    if (env.source[0].pending_count < 150) send_random(300, 0, 64, 1, 1024, 10);
    cycles(200 + $urandom % 1500);

    // Pulse
    @(posedge sb_clk);
    #(assert_ps);
    sb_rst_n = 1'b0;
    repeat (length) @(posedge sb_clk);
    #(release_ps);
    sb_rst_n = 1'b1;
    normal_at_end = sb_seen.normal;
    $display("[%0d] reset %0d: %0d sideband cycles, edges %0d and %0d ps after a rising edge",
             tb_cycle, k, length, assert_ps, release_ps);
    if (length >= 15) lengths_seen |= 1;
    if (length <= 3) lengths_seen |= 2;

    // Normal frames resume
    wait_start = tb_cycle;
    while (sb_seen.normal == normal_at_end) begin
      if (tb_cycle - wait_start > 20000)
        tb_fail($sformatf("no normal frame within 20,000 cycles of reset %0d", k));
      cycles(8);
    end
    $display("[%0d] first normal frame %0d cycles after the release", tb_cycle,
             tb_cycle - wait_start);
    cycles(100);

    read_count(InstTx, EvRetrain, retrain_after);
    if (retrain_after != retrain_before) begin
      $display("[%0d] ERROR reset %0d (%0d cycles, edges at %0d and %0d ps) retrained mc_top_tx",
               tb_cycle, k, length, assert_ps, release_ps);
      retrain_resets++;
      retrain_before = retrain_after;
      wait_link_up(100000);
    end
  end

  // Delivery, then the counts
  drain(400000);
  read_count(InstTx, EvRetrain, retrain_after);
  apb_read(InstTx, RegStatus, value);
  $display("%0d resets, %0d of them retrained mc_top_tx, COUNT[9] %0d", Resets, retrain_resets,
           retrain_after);
  $display("training frames at an active mc_top_tx: %0d, %0d with a zero body, %0d not ready",
           training_active, zero_body_active, retrain_frames_active);
  if (lengths_seen != 3) $display("note: the seed drew no reset of 1 to 3 or of 15 to 20 cycles");
  if (training_active == 0 || body_watch.normal == 0)
    tb_fail("the body check saw no training frame at an active mc_top_tx");
  if (zero_body_active != 0)
    tb_fail($sformatf("%0d training frames with a zero body reached an active mc_top_tx, first at cycle %0d",
                      zero_body_active, first_zero_body_cycle));
  if (retrain_frames_active != 0)
    tb_fail($sformatf("%0d training frames other than a ready exchange reached an active mc_top_tx",
                      retrain_frames_active));
  if (retrain_resets != 0 || retrain_after != 0)
    tb_fail($sformatf("%0d of %0d sideband resets of mc_top_rx retrained mc_top_tx", retrain_resets,
                      Resets));
  if (value[2:0] != StateActive) tb_fail($sformatf("mc_top_tx ends in state %0d", value[2:0]));
  check_count(InstRx, EvRetrain, 0, "retrain");
  finish_test();
endtask
