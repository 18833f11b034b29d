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
    input logic rst_n,

    input mc_ctrl_t ctrl,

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

  mc_train_rx #(
      .CFG(CFG)
  ) u_train (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .exp_seq        (exp_seq),
      .phy_rx_ready   (phy_rx_ready),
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
      .sb_train_en    (sb_train_en),
      .sb_train       (sb_train),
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

endmodule
