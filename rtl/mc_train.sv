// =============================================================================
// mc_train.sv : lane discovery, exchange handshake and retrain
// =============================================================================

module mc_train
  import mc_pkg::*;
  import mc_lane_pkg::*;
#(
    // Training does not depend on the configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter mc_cfg_t CFG = CFG_A
    /* verilator lint_on UNUSEDPARAM */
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
    input mc_seq_t  exp_seq,
    input logic     retrain_req,
    input logic     phy_rx_ready,

    // Transmit lanes
    output logic                                tx_active,
    output mc_width_e                           tx_width,
    output logic      [Lanes-1:0]               tx_lane_en,
    output logic      [Lanes-1:0][LaneIdxW-1:0] tx_lane_slot,
    output logic                                train_valid,
    output logic      [Lanes-1:0][   LaneW-1:0] train_word,
    input  logic                                train_take,

    // Receive lanes
    input  logic      [ Lanes-1:0][   LaneW-1:0] lane_word,
    input  logic      [ Lanes-1:0]               lane_valid,
    input  logic      [ Lanes-1:0]               lane_train,
    input  logic      [ Lanes-1:0]               lane_lock,
    output logic                                 align_start,
    output logic      [CountW-1:0]               align_count,
    output logic      [ Lanes-1:0]               lanes_used,
    input  logic                                 aligned,
    input  logic                                 align_err,
    output mc_width_e                            rx_width,
    output logic      [ Lanes-1:0][LaneIdxW-1:0] lane_phys,
    output logic                                 flit_en,
    output logic                                 rx_active,
    input  logic                                 train_col,
    input  logic      [ LaneW-1:0]               train_slot_word,
    input  logic                                 marker_fail,
    input  logic                                 slot_valid,
    input  mc_ftype_e                            slot_type,

    // Link control and status
    output mc_link_ctl_t link,
    output mc_status_t   status,
    output logic         retrain_evt,
    output logic         timeout_evt,
    output logic         link_up_evt,
    output logic         link_down_evt
);

  // ===========================================================================
  // Nets between the halves and the state machine
  // ===========================================================================

  mc_train_view_t              view;
  logic                        go_active;
  mc_train_msg_t               tx_msg;
  mc_link_state_e              link_state;

  // Only the handshake fields of a received message are read
  /* verilator lint_off UNUSEDSIGNAL */
  mc_train_msg_t               rx_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  mc_train_round_t             round;
  logic                        lane_cause;
  logic            [Lanes-1:0] rx_good;
  logic            [Lanes-1:0] rx_peer_set;

  logic            [Lanes-1:0] peer_rx_set;
  mc_seq_t                     peer_exp_now;
  logic                        peer_width_ok;
  mc_width_e                   tx_width_next;

  // ===========================================================================
  // State machine
  // ===========================================================================

  mc_train_fsm u_fsm (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .round        (round),
      .round_clear  (round.round_restart),
      .clear_found  (1'b0),
      .retrain_cause(retrain_req || lane_cause),
      .peer_width_ok(peer_width_ok),
      .peer_exp_now (peer_exp_now),
      .tx_width_next(tx_width_next),
      .rx_width_next(rx_width),
      .exp_seq      (exp_seq),
      .rx_lanes     (rx_peer_set),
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

  mc_train_receive u_receive (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .phy_rx_ready   (phy_rx_ready),
      .view           (view),
      .go_active      (go_active),
      .lane_word      (lane_word),
      .lane_valid     (lane_valid),
      .lane_train     (lane_train),
      .lane_lock      (lane_lock),
      .align_start    (align_start),
      .align_count    (align_count),
      .lanes_used     (lanes_used),
      .aligned        (aligned),
      .align_err      (align_err),
      .rx_width       (rx_width),
      .lane_phys      (lane_phys),
      .flit_en        (flit_en),
      .rx_active      (rx_active),
      .train_col      (train_col),
      .train_slot_word(train_slot_word),
      .marker_fail    (marker_fail),
      .slot_valid     (slot_valid),
      .slot_type      (slot_type),
      .msg            (rx_msg),
      .round          (round),
      .lane_cause     (lane_cause),
      .rx_good        (rx_good),
      .rx_peer_set    (rx_peer_set)
  );

  // ===========================================================================
  // Transmit lanes
  // ===========================================================================

  mc_train_send u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (view.state),
      .msg          (tx_msg),
      .capture      (round.take && !rx_msg.req),
      .peer_exp_in  (rx_msg.exp_seq),
      .peer_lanes_in(rx_msg.rx_lanes),
      .tx_active    (tx_active),
      .tx_width     (tx_width),
      .tx_lane_en   (tx_lane_en),
      .tx_lane_slot (tx_lane_slot),
      .train_valid  (train_valid),
      .train_word   (train_word),
      .train_take   (train_take),
      .peer_rx_set  (peer_rx_set),
      .peer_exp_now (peer_exp_now),
      .peer_width_ok(peer_width_ok),
      .tx_width_next(tx_width_next)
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
    status.rx_lane_map = lane_map_of(rx_width, lane_phys);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      link.active |-> link.tx_width != W_NONE && link.rx_width != W_NONE);

endmodule
