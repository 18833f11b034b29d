// =============================================================================
// mc_link_phy_tx.sv : build B transmit lanes and training
// =============================================================================

module mc_link_phy_tx
  import mc_pkg::*;
  import mc_lane_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B,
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

    // Flits from the framer
    input  logic  flit_valid,
    output logic  flit_ready,
    input  flit_t flit,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // Sideband frames from the receiving end
    input logic         sb_train_valid,
    // Only the message fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mc_sb_train_t sb_train,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         sb_normal_valid,

    // Link control and status
    input  logic         retrain_req,
    output mc_link_ctl_t link,
    output mc_status_t   status,
    output logic         retrain_evt,
    output logic         timeout_evt,
    output logic         link_up_evt,
    output logic         link_down_evt
);

  localparam int unsigned PeerFrames = 2;  // normal frames that show an active peer
  localparam int unsigned FramesW = $clog2(PeerFrames + 1);

  // ===========================================================================
  // Nets between the transmit half and the state machine
  // ===========================================================================

  // The attempt limit is read by the state machine alone here
  /* verilator lint_off UNUSEDSIGNAL */
  mc_train_view_t              view;
  /* verilator lint_on UNUSEDSIGNAL */
  mc_train_state_e             state;
  logic                        quiet;
  logic                        discovered;
  logic                        go_active;
  mc_train_msg_t               tx_msg;
  mc_link_state_e              link_state;
  logic            [Lanes-1:0] peer_rx_set;
  mc_seq_t                     peer_exp_now;
  logic                        peer_width_ok;
  mc_width_e                   tx_width_next;
  mc_width_e                   tx_width;

  assign state      = view.state;
  assign quiet      = view.quiet;
  assign discovered = view.discovered;

  // ===========================================================================
  // Received messages
  // ===========================================================================

  logic msg_valid;
  logic msg_train;
  logic msg_exch;
  logic msg_benign;
  logic take_exchange;
  logic new_round;

  assign msg_valid = sb_train_valid && !quiet;
  assign msg_train = sb_train.kind == 2'(MSG_TRAIN);
  assign msg_exch = sb_train.kind == 2'(MSG_EXCHANGE);

  // Trailing exchange frames of the round just finished are harmless
  assign msg_benign = msg_exch && sb_train.ready && !sb_train.req;

  // Exchange frames count only after a training frame of the round
  assign take_exchange = msg_valid && msg_exch &&
      (state == T_EXCH || (state == T_DISC && discovered));
  assign new_round = state == T_EXCH && msg_valid && msg_train && !sb_train.seen;

  // ===========================================================================
  // Normal frames in a row while exchanging
  // ===========================================================================

  logic [FramesW-1:0] frame_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_run <= '0;
    else if (state != T_EXCH || sb_train_valid) frame_run <= '0;
    else if (sb_normal_valid && frame_run != FramesW'(PeerFrames)) frame_run <= frame_run + 1'b1;
  end

  // ===========================================================================
  // State machine
  // ===========================================================================

  mc_train_round_t round;

  // A training frame of a new round counts as the peer seen in it
  assign round = '{
          search_ok: !quiet,
          found: msg_valid && msg_train,
          exch_enter: msg_valid && discovered && (msg_exch || (msg_train && sb_train.seen)),
          round_restart: new_round,
          take: take_exchange,
          peer_req: sb_train.req,
          peer_grant: sb_train.grant,
          peer_ready: sb_train.ready,
          peer_run_full: frame_run == FramesW'(PeerFrames)
      };

  // This end receives no lanes and holds no receive buffer, so rx_lanes,
  // exp and init_hold are sent as zero. Its round is found on a training
  // frame, which is already the peer training word that seen requires.
  mc_train_fsm u_fsm (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .round        (round),
      .round_clear  (new_round && !go_active),
      .clear_found  (1'b1),
      .retrain_cause(retrain_req || (msg_valid && !msg_benign)),
      .align_err    (1'b0),
      .peer_train   (1'b1),
      .init_hold    (1'b0),
      .peer_width_ok(peer_width_ok),
      .peer_exp_now (peer_exp_now),
      .tx_width_next(tx_width_next),
      .rx_width_next(W_NONE),
      .exp_seq      ('0),
      .rx_lanes     ('0),
      .view         (view),
      .go_active    (go_active),
      .msg          (tx_msg),
      .link_state   (link_state),
      .link         (link),
      .retrain_evt  (retrain_evt),
      .timeout_evt  (timeout_evt),
      .link_up_evt  (link_up_evt),
      .link_down_evt(link_down_evt)
  );

  // ===========================================================================
  // Transmit lanes
  // ===========================================================================

  mc_train_send #(
      .CFG   (CFG),
      .flit_t(flit_t)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (state),
      .msg          (tx_msg),
      .capture      (take_exchange && !sb_train.req),
      .peer_exp_in  (sb_train.exp_seq),
      .peer_lanes_in(sb_train.rx_lanes),
      .flit_valid   (flit_valid),
      .flit_ready   (flit_ready),
      .flit         (flit),
      .phy_tx_data  (phy_tx_data),
      .phy_tx_valid (phy_tx_valid),
      .phy_tx_ready (phy_tx_ready),
      .peer_rx_set  (peer_rx_set),
      .peer_exp_now (peer_exp_now),
      .peer_width_ok(peer_width_ok),
      .tx_width_next(tx_width_next),
      .tx_width     (tx_width)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    status          = '0;
    status.state    = link_state;
    status.tx_width = tx_width;
    status.tx_lanes = peer_rx_set;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ready_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> link.active);

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n) link.active |-> link.tx_width != W_NONE);

  a_quiet_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !take_exchange && !new_round);

endmodule
