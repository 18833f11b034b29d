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
    body_watch.edge_in(sb_rx_clk, sb_rx_sync === 1'b1, sb_wire_data, sb_left_ps());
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
  $display("[%0d] training frame at an active mc_top_tx, body %h", tb_cycle, frame[55:4]);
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

// The first frame after a release, seen at the mc_top_rx end of the wire,
// must be a normal frame or a ready exchange frame with req clear
function automatic bit first_frame_ok(bit [63:0] frame);
  mc_sb_train_t body;
  if (tb_frame_crc(frame[55:0]) != frame[63:56]) return 0;
  if (frame[3:0] inside {SbAckOnly, SbOneCred, SbTwoCred}) return 1;
  body = mc_sb_train_t'(frame[55:4]);
  return frame[3:0] == SbTrain && body.kind == 2'd1 && body.ready && !body.req;
endfunction

// Release time of an aimed reset: 50 to 400 ps ahead of a rising sideband
// edge and at most 500 ps after a rising core edge, so that the framer leaves
// its reset as early as it can against the core side of its crossings.
// Called right after a rising sideband edge, it returns the delay to wait.
function automatic int unsigned aimed_release_ps(longint now_ps);
  longint next_edge = now_ps + 2 * sb_half_ps;
  longint core_phase = (next_edge - 1500) % 3000;
  int unsigned lowest, highest;
  if (core_phase < 50 || core_phase > 900) return 0;
  lowest  = core_phase > 550 ? int'(core_phase) - 500 : 50;
  highest = core_phase < 400 ? int'(core_phase) : 400;
  return 2 * sb_half_ps - (lowest + $urandom % (highest - lowest + 1));
endfunction

// sb_rst_n of mc_top_rx is pulsed many times in mid-traffic. Each pulse is 1
// to 20 sideband cycles long. Its edges fall at random offsets from a rising
// sideband edge, and every third release is aimed as above. The first frame
// after every release is checked at the pins, and must be complete at the
// mc_top_tx end of the wire within the bound of the first frame plus one
// frame and the wire.
task automatic test_sb_reset_no_retrain(int unsigned variant);
  localparam int unsigned Resets = 40;
  localparam int unsigned AimedMin = 12;
  bit [31:0] retrain_before, retrain_after, value;
  int unsigned retrain_resets = 0;
  int unsigned lengths_seen = 0;
  int unsigned aimed_checked = 0;
  int unsigned first_checked = 0;
  int unsigned first_training = 0;
  longint unsigned normal_at_end, frames_at_end, wait_start, release_cycle, first_cycles_max = 0;
  longint first_bound;

  sb_reset_clock(variant);
  bring_up();
  report_sideband_clock();
  first_bound = (6 * 3000 + 26 * 2 * longint'(sb_half_ps) + sb_wire_ps + SbClockDelayPs) / 3000 + 1;
  env.sink[1].ready_pct = 90;
  send_random(600, 0, 64, 1, 1024, 10);
  cycles(3000);
  read_count(InstTx, EvRetrain, retrain_before);
  if (retrain_before != 0) tb_fail($sformatf("%0d retrains before the first reset", retrain_before));

  for (int k = 0; k < Resets; k++) begin
    int unsigned length = 1 + $urandom % 20;
    int unsigned assert_ps = $urandom % (2 * sb_half_ps);
    int unsigned release_ps = $urandom % (2 * sb_half_ps);
    bit aimed = k % 3 == 0;
    string kind = aimed ? "aimed" : "random";
    bit [63:0] first;

    if (env.source[0].pending_count < 150) send_random(300, 0, 64, 1, 1024, 10);
    cycles(200 + $urandom % 1500);

    // Pulse
    @(posedge sb_clk);
    #(assert_ps);
    sb_rst_n = 1'b0;
    repeat (length) @(posedge sb_clk);
    if (aimed) begin
      release_ps = aimed_release_ps($time);
      while (release_ps == 0) begin
        @(posedge sb_clk);
        release_ps = aimed_release_ps($time);
      end
    end
    #(release_ps);
    sb_rst_n = 1'b1;
    release_cycle = tb_cycle;
    normal_at_end = sb_seen.normal;
    frames_at_end = sb_sent.frames;
    $display("[%0d] reset %0d: %0d sideband cycles, edges %0d and %0d ps after a rising edge, %s",
             tb_cycle, k, length, assert_ps, release_ps, kind);
    if (length >= 15) lengths_seen |= 1;
    if (length <= 3) lengths_seen |= 2;

    // First frame after the release
    while (sb_sent.frames == frames_at_end) begin
      if (tb_cycle - release_cycle > first_bound)
        tb_fail($sformatf("no frame within %0d cycles of the release of reset %0d", first_bound, k));
      cycles(1);
    end
    first = sb_sent.last_frame;
    if (!first_frame_ok(first))
      tb_fail($sformatf("first frame after reset %0d is %h", k, first));
    first_checked++;
    if (aimed) aimed_checked++;
    if (first[3:0] == SbTrain) first_training++;
    if (tb_cycle - release_cycle > first_cycles_max) first_cycles_max = tb_cycle - release_cycle;

    // Normal frames resume
    wait_start = tb_cycle;
    while (sb_seen.normal == normal_at_end) begin
      if (tb_cycle - wait_start > 20000)
        tb_fail($sformatf("no normal frame within 20,000 cycles of reset %0d", k));
      cycles(8);
    end
    $display("[%0d] first frame type %0h, first normal frame %0d cycles after the release", tb_cycle,
             first[3:0], tb_cycle - release_cycle);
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
  $display("first frames checked: %0d, %0d after an aimed release, %0d training, latest %0d cycles (bound %0d)",
           first_checked, aimed_checked, first_training, first_cycles_max, first_bound);
  $display("training frames at an active mc_top_tx: %0d, %0d with a zero body, %0d not ready",
           training_active, zero_body_active, retrain_frames_active);
  if (lengths_seen != 3) $display("note: the seed drew no reset of 1 to 3 or of 15 to 20 cycles");
  if (first_checked != Resets || aimed_checked < AimedMin || body_watch.normal == 0)
    tb_fail($sformatf("%0d first frames checked, %0d after an aimed release", first_checked,
                      aimed_checked));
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
