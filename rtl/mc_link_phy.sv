// =============================================================================
// mc_link_phy.sv : lanes and link training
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
  // Nets between lanes and training
  // ===========================================================================

  logic                                   tx_active;
  mc_width_e                              tx_width;
  logic      [   Lanes-1:0]               tx_lane_en;
  logic      [   Lanes-1:0][LaneIdxW-1:0] tx_lane_slot;
  logic                                   train_valid;
  logic      [   Lanes-1:0][   LaneW-1:0] train_word;
  logic                                   train_take;

  logic      [   Lanes-1:0][   LaneW-1:0] lane_word;
  logic      [   Lanes-1:0]               lane_valid;
  logic      [   Lanes-1:0]               lane_train;
  logic      [   Lanes-1:0]               lane_lock;
  logic                                   align_start;
  logic      [  CountW-1:0]               align_count;
  logic      [   Lanes-1:0]               lanes_used;
  logic                                   aligned;
  logic                                   align_err;
  mc_width_e                              rx_width;
  logic      [   Lanes-1:0][LaneIdxW-1:0] lane_phys;
  logic                                   flit_en;
  logic                                   rx_active;
  // The stream flag is watched by the lane testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   train_col;
  logic      [   LaneW-1:0]               train_slot_word;
  logic                                   lane_marker_err;
  logic      [LaneIdxW-1:0]               lane_marker_lane;
  logic                                   marker_fail;
  logic                                   slot_valid;
  flit_t                                  slot_flit;

  // ===========================================================================
  // Transmit lanes
  // ===========================================================================

  mc_lane_tx #(
      .CFG   (CFG),
      .flit_t(flit_t)
  ) u_lane_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (tx_active),
      .width       (tx_width),
      .lane_en     (tx_lane_en),
      .lane_slot   (tx_lane_slot),
      .train_valid (train_valid),
      .train_word  (train_word),
      .train_take  (train_take),
      .flit_valid  (flit_valid),
      .flit_ready  (flit_ready),
      .flit        (flit),
      .phy_tx_data (phy_tx_data),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_ready(phy_tx_ready)
  );

  // ===========================================================================
  // Receive lanes
  // ===========================================================================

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
      .marker_err_lane (lane_marker_lane),
      .marker_fail     (marker_fail),
      .rx_flit_valid   (slot_valid),
      .rx_flit         (slot_flit)
  );

  // Flits reach the checker only while active
  assign rx_flit_valid   = slot_valid && rx_active;
  assign rx_flit         = slot_flit;
  assign marker_err_evt  = lane_marker_err && rx_active;
  assign marker_err_lane = lane_marker_lane;

  // ===========================================================================
  // Training
  // ===========================================================================

  mc_train #(
      .CFG(CFG)
  ) u_train (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .exp_seq        (exp_seq),
      .retrain_req    (retrain_req),
      .phy_rx_ready   (phy_rx_ready),
      .tx_active      (tx_active),
      .tx_width       (tx_width),
      .tx_lane_en     (tx_lane_en),
      .tx_lane_slot   (tx_lane_slot),
      .train_valid    (train_valid),
      .train_word     (train_word),
      .train_take     (train_take),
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
      .marker_fail    (marker_fail && rx_active),
      .slot_valid     (slot_valid),
      .slot_type      (mc_ftype_e'(slot_flit[3:0])),
      .link           (link),
      .status         (status),
      .retrain_evt    (retrain_evt),
      .timeout_evt    (timeout_evt),
      .link_up_evt    (link_up_evt),
      .link_down_evt  (link_down_evt)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_flit_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> link.active);

  a_ready_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> link.active);

endmodule
