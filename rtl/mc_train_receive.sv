// =============================================================================
// mc_train_receive.sv : receive lanes, discovery and slot messages
// =============================================================================

module mc_train_receive
  import mc_pkg::*;
  import mc_lane_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type flit_t = mc_flit_t
) (
    input logic clk,
    // The assertions' disable iff reads as a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the link fields of the shared settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mc_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

    // Flits to the checker
    output logic                 rx_flit_valid,
    output flit_t                rx_flit,
    output logic                 marker_err_evt,
    output logic  [LaneIdxW-1:0] marker_err_lane,

    // From the state machine
    input mc_train_view_t view,
    input logic           go_active,

    // To the state machine and status
    output mc_train_msg_t                        msg,
    output mc_train_round_t                      round,
    output logic                                 lane_cause,
    output logic                                 align_err,
    output logic                                 peer_train,
    output mc_width_e                            rx_width,
    output logic            [         Lanes-1:0] rx_good,
    output logic            [         Lanes-1:0] rx_peer_set,
    output logic            [Lanes*LaneIdxW-1:0] rx_lane_map
);

  localparam int unsigned PeerFlits = 8;  // flit slots that show an active peer
  localparam int unsigned FlitsW = $clog2(PeerFlits + 1);

  mc_train_state_e state;
  logic            quiet;
  logic            discovered;
  logic            attempt_over;
  logic            take;
  logic            search_ok;
  logic            exch_enter;
  logic            round_restart;
  logic            peer_run_full;

  assign state        = view.state;
  assign quiet        = view.quiet;
  assign discovered   = view.discovered;
  assign attempt_over = view.attempt_over;

  // ===========================================================================
  // Receive lanes
  // ===========================================================================

  logic      [ Lanes-1:0][   LaneW-1:0] lane_word;
  logic      [ Lanes-1:0]               lane_valid;
  logic      [ Lanes-1:0]               lane_train;
  logic      [ Lanes-1:0]               lane_lock;
  logic                                 align_start;
  logic      [CountW-1:0]               align_count;
  logic      [ Lanes-1:0]               lanes_used;
  logic                                 aligned;
  logic      [ Lanes-1:0][LaneIdxW-1:0] lane_phys;
  logic                                 flit_en;
  logic                                 rx_active;
  // The stream flag is watched by the lane testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 train_col;
  logic      [ LaneW-1:0]               train_slot_word;
  logic                                 lane_marker_err;
  logic                                 marker_fail;
  logic                                 slot_valid;
  flit_t                                slot_flit;
  mc_ftype_e                            slot_type;

  mc_lane_rx #(
      .CFG   (CFG),
      .flit_t(flit_t)
  ) u_lane_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_rx_data     (phy_rx_data),
      .phy_rx_valid    (phy_rx_valid),
      .phy_rx_lock     (phy_rx_lock),
      .lane_word       (lane_word),
      .lane_valid      (lane_valid),
      .lane_train      (lane_train),
      .lane_lock       (lane_lock),
      .align_start     (align_start),
      .align_count     (align_count),
      .lanes_used      (lanes_used),
      .aligned         (aligned),
      .align_err       (align_err),
      .width           (rx_width),
      .lane_phys       (lane_phys),
      .flit_en         (flit_en),
      .marker_err_limit(ctrl.marker_err_limit),
      .stream          (stream),
      .train_col       (train_col),
      .train_slot_word (train_slot_word),
      .marker_err_evt  (lane_marker_err),
      .marker_err_lane (marker_err_lane),
      .marker_fail     (marker_fail),
      .rx_flit_valid   (slot_valid),
      .rx_flit         (slot_flit)
  );

  // Flits reach the checker only while active
  assign rx_flit_valid  = slot_valid && rx_active;
  assign rx_flit        = slot_flit;
  assign marker_err_evt = lane_marker_err && rx_active;
  assign slot_type      = mc_ftype_e'(slot_flit[3:0]);
  assign rx_lane_map    = lane_map_of(rx_width, lane_phys);

  // ===========================================================================
  // Lane discovery
  // ===========================================================================

  logic disc_restart;
  logic disc_release;
  logic disc_advance;
  logic disc_done;
  logic disc_found;
  logic lane_lost;
  logic lock_ok;

  mc_train_disc u_disc (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (disc_restart),
      .release_lanes(disc_release),
      .advance      (disc_advance),
      .active       (state == T_ACTIVE),
      .lane_word    (lane_word),
      .lane_valid   (lane_valid),
      .lane_train   (lane_train),
      .lane_lock    (lane_lock),
      .align_start  (align_start),
      .align_count  (align_count),
      .lanes_used   (lanes_used),
      .aligned      (aligned),
      .align_err    (align_err),
      .rx_width     (rx_width),
      .lane_phys    (lane_phys),
      .done         (disc_done),
      .found        (disc_found),
      .rx_good      (rx_good),
      .rx_peer_set  (rx_peer_set),
      .lane_lost    (lane_lost),
      .lock_ok      (lock_ok)
  );

  // ===========================================================================
  // Received messages
  // ===========================================================================

  // Messages are read from deskewed training slots, never from a single lane.
  // An active side then sees the trailing words of the round in the same order
  // as the words it went active on, whatever the skew.

  // Only the message fields of a slot word are read here
  /* verilator lint_off UNUSEDSIGNAL */
  mc_train_word_t msg_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           msg_valid;
  logic           slot_benign;
  logic           peer_flit;
  logic           new_round;
  logic           round_live;

  assign msg_word = train_slot_word;
  assign msg = msg_word.msg;
  assign msg_valid = !quiet && discovered && train_col;

  // Trailing exchange words of the round just finished are harmless
  assign slot_benign = msg.kind == MSG_EXCHANGE && msg.ready && !msg.req;

  assign peer_flit = slot_valid && (slot_type == FT_IDLE || slot_type == FT_DATA ||
                                    slot_type == FT_IDLE_NAK || slot_type == FT_DATA_NAK);

  // Discovery can complete on the peer's trailing exchange words after a
  // retrain that keeps lock. Exchange words count, and seen is sent, only once
  // a peer training word of this round has arrived, because the exchange words
  // can belong to the round before. Seen is read from training words alone,
  // because its value in an exchange word is undefined.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) peer_train <= 1'b0;
    else if ((state != T_DISC && state != T_EXCH) || round_restart) peer_train <= 1'b0;
    else if (msg_valid && msg.kind == MSG_TRAIN) peer_train <= 1'b1;
  end

  assign take = msg_valid && msg.kind == MSG_EXCHANGE && peer_train &&
      (state == T_EXCH || (state == T_DISC && disc_done));
  assign new_round = state == T_EXCH && msg_valid && msg.kind == MSG_TRAIN && !msg.seen;
  assign exch_enter = disc_done && msg_valid &&
      ((msg.kind == MSG_EXCHANGE && peer_train) || (msg.kind == MSG_TRAIN && msg.seen));

  // ===========================================================================
  // Round control
  // ===========================================================================

  assign lane_cause = (marker_fail && rx_active) || align_err || lane_lost || !phy_rx_ready ||
      (train_col && !slot_benign);
  assign round_restart = (state == T_DISC || state == T_EXCH) &&
      (new_round || (disc_done && (lane_lost || align_err)));

  // Discovery follows the state machine, in its order of priority
  assign round_live = (state == T_DISC || state == T_EXCH) && ctrl.link_enable && !attempt_over;
  assign search_ok = !quiet && phy_rx_ready && lock_ok;
  assign disc_restart = (state == T_WAIT && ctrl.link_enable && !attempt_over && search_ok) ||
      (round_live && !go_active && round_restart) || state == T_RETRAIN;
  assign disc_release = ((state == T_DISC || state == T_EXCH) && !round_live) ||
      (state == T_ACTIVE && !ctrl.link_enable);
  assign disc_advance = state == T_DISC && round_live && !go_active && !round_restart;

  // ===========================================================================
  // Peer flit run while exchanging
  // ===========================================================================

  logic [FlitsW-1:0] flit_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flit_run <= '0;
    else if (state != T_EXCH || train_col || (slot_valid && !peer_flit)) flit_run <= '0;
    else if (peer_flit && flit_run != FlitsW'(PeerFlits)) flit_run <= flit_run + 1'b1;
  end

  assign peer_run_full = flit_run == FlitsW'(PeerFlits);

  assign round = '{
          search_ok: search_ok,
          found: disc_found,
          exch_enter: exch_enter,
          round_restart: round_restart,
          take: take,
          peer_req: msg.req,
          peer_grant: msg.grant,
          peer_ready: msg.ready,
          peer_run_full: peer_run_full
      };

  // ===========================================================================
  // Lane control
  // ===========================================================================

  assign rx_active = state == T_ACTIVE;
  assign flit_en   = (state == T_DISC && disc_done) || state == T_EXCH ||
      state == T_START || state == T_ACTIVE;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_take_in_round :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> state == T_DISC || state == T_EXCH);

  a_quiet_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !take && !new_round);

  a_exchange_in_round :
  assert property (@(posedge clk) disable iff (!rst_n) state == T_EXCH |-> peer_train);

endmodule
