// =============================================================================
// mc_link_phy.sv : build A lanes and link training
// =============================================================================

module mc_link_phy
  import mc_pkg::*;
  import mc_lane_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type flit_t = mc_flit_t
) (
    input logic clk,
    input logic rst_n,

    input mc_ctrl_t ctrl,

    // Flits from the framer
    input  logic  flit_valid,
    output logic  flit_ready,
    input  flit_t flit,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

    // Flits to the checker
    output logic  rx_flit_valid,
    output flit_t rx_flit,

    // Protocol state and link control
    input  mc_seq_t                     exp_seq,
    input  logic                        retrain_req,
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

  // ===========================================================================
  // Nets between the halves and the state machine
  // ===========================================================================

  mc_train_view_t                       view;
  logic                                 go_active;
  mc_train_msg_t                        tx_msg;
  mc_link_state_e                       link_state;

  // Only the handshake fields of a received message are read
  /* verilator lint_off UNUSEDSIGNAL */
  mc_train_msg_t                        rx_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  mc_train_round_t                      round;
  logic                                 lane_cause;
  logic                                 align_err;
  logic                                 peer_train;
  mc_width_e                            rx_width;
  logic            [         Lanes-1:0] rx_good;
  logic            [         Lanes-1:0] rx_peer_set;
  logic            [Lanes*LaneIdxW-1:0] rx_lane_map;

  mc_width_e                            tx_width;
  logic            [         Lanes-1:0] peer_rx_set;
  mc_seq_t                              peer_exp_now;
  logic                                 peer_width_ok;
  mc_width_e                            tx_width_next;

  // ===========================================================================
  // Training state machine
  // ===========================================================================

  mc_train_fsm u_fsm (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .round        (round),
      .round_clear  (round.round_restart),
      .clear_found  (1'b0),
      .retrain_cause(retrain_req || lane_cause),
      .align_err    (align_err),
      .peer_train   (peer_train),
      .peer_width_ok(peer_width_ok),
      .peer_exp_now (peer_exp_now),
      .tx_width_next(tx_width_next),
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
  // Transmit lanes
  // ===========================================================================

  mc_train_send #(
      .CFG   (CFG),
      .flit_t(flit_t)
  ) u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (view.state),
      .msg          (tx_msg),
      .capture      (round.take && !rx_msg.req),
      .peer_exp_in  (rx_msg.exp_seq),
      .peer_lanes_in(rx_msg.rx_lanes),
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
    status             = '0;
    status.state       = link_state;
    status.tx_width    = tx_width;
    status.rx_width    = rx_width;
    status.tx_lanes    = peer_rx_set;
    status.rx_lanes    = rx_good;
    status.rx_lane_map = rx_lane_map;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_flit_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> link.active);

  a_ready_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> link.active);

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      link.active |-> link.tx_width != W_NONE && link.rx_width != W_NONE);

endmodule
