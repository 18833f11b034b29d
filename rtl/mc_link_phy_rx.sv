// =============================================================================
// mc_link_phy_rx.sv : build B receive lanes and training
// =============================================================================

module mc_link_phy_rx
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

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

    // Flits to the checker
    output logic  rx_flit_valid,
    output flit_t rx_flit,

    // Sideband training frames to the transmitting end
    output logic         sb_train_en,
    output mc_sb_train_t sb_train,

    // Protocol state and link control
    input  mc_seq_t                     exp_seq,
    input  logic                        init_hold,
    output mc_link_ctl_t                link,
    output mc_status_t                  status,
    output logic                        marker_err_evt,
    output logic         [LaneIdxW-1:0] marker_err_lane,
    output logic                        retrain_evt,
    output logic                        timeout_evt,
    output logic                        link_up_evt,
    output logic                        link_down_evt
);

  localparam int unsigned AckSettle = 32;  // training frames kept after activation
  localparam int unsigned SettleAckW = $clog2(AckSettle + 1);

  // ===========================================================================
  // Nets between the receive half and the state machine
  // ===========================================================================

  mc_train_view_t                       view;
  logic                                 go_active;
  mc_link_state_e                       link_state;

  // Only the handshake fields of the messages are read
  /* verilator lint_off UNUSEDSIGNAL */
  mc_train_msg_t                        tx_msg;
  mc_train_msg_t                        rx_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  mc_train_round_t                      round;
  logic                                 lane_cause;
  logic                                 align_err;
  logic                                 peer_train;
  logic            [         Lanes-1:0] rx_good;
  logic            [         Lanes-1:0] rx_peer_set;
  mc_width_e                            rx_width;
  logic            [Lanes*LaneIdxW-1:0] rx_lane_map;

  // ===========================================================================
  // State machine
  // ===========================================================================

  // The transmitting end reports no lanes, its width is chosen here
  mc_train_fsm u_fsm (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .round        (round),
      .round_clear  (round.round_restart),
      .clear_found  (1'b0),
      .retrain_cause(lane_cause),
      .align_err    (align_err),
      .peer_train   (peer_train),
      .peer_width_ok(1'b1),
      .peer_exp_now ('0),
      .tx_width_next(W_NONE),
      .rx_width_next(rx_width),
      .exp_seq      (exp_seq),
      .rx_lanes     (rx_peer_set),
      .init_hold    (init_hold),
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
  // Receive lanes
  // ===========================================================================

  mc_train_receive #(
      .CFG   (CFG),
      .flit_t(flit_t)
  ) u_receive (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .phy_rx_data    (phy_rx_data),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rx_lock    (phy_rx_lock),
      .phy_rx_ready   (phy_rx_ready),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit        (rx_flit),
      .marker_err_evt (marker_err_evt),
      .marker_err_lane(marker_err_lane),
      .view           (view),
      .go_active      (go_active),
      .msg            (rx_msg),
      .round          (round),
      .lane_cause     (lane_cause),
      .align_err      (align_err),
      .peer_train     (peer_train),
      .rx_width       (rx_width),
      .rx_good        (rx_good),
      .rx_peer_set    (rx_peer_set),
      .rx_lane_map    (rx_lane_map)
  );

  // ===========================================================================
  // Sideband training frames
  // ===========================================================================

  logic [SettleAckW-1:0] ack_settle;

  // Training frames continue while the acknowledge synchronizer of the
  // sideband loads E, which jumps to zero at link.init.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_settle <= '0;
    else if (view.state == T_START) ack_settle <= SettleAckW'(AckSettle);
    else if (ack_settle != '0) ack_settle <= ack_settle - 1'b1;
  end

  // While the acknowledge settles the frames repeat the last exchange
  // message, which an active peer ignores.
  always_comb begin
    sb_train          = '0;
    sb_train.rx_lanes = rx_peer_set;
    if (view.state == T_ACTIVE) begin
      sb_train.kind    = 2'(MSG_EXCHANGE);
      sb_train.ready   = 1'b1;
      sb_train.exp_seq = exp_seq;
    end else begin
      sb_train.kind    = 2'(tx_msg.kind);
      sb_train.seen    = tx_msg.seen;
      sb_train.req     = tx_msg.req;
      sb_train.grant   = tx_msg.grant;
      sb_train.ready   = tx_msg.ready;
      sb_train.exp_seq = tx_msg.exp_seq;
    end
  end

  assign sb_train_en = view.state != T_ACTIVE || ack_settle != '0;

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    status             = '0;
    status.state       = link_state;
    status.rx_width    = rx_width;
    status.rx_lanes    = rx_good;
    status.rx_lane_map = rx_lane_map;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_flit_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> link.active);

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n) link.active |-> link.rx_width != W_NONE);

  a_frames_until_active :
  assert property (@(posedge clk) disable iff (!rst_n) !link.active |-> sb_train_en);

endmodule
