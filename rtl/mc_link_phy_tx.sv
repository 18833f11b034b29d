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

    // Sideband frames from the receiving end
    input logic         sb_train_valid,
    input mc_sb_train_t sb_train,
    input logic         sb_normal_valid,

    // Link control
    input  logic         retrain_req,
    output mc_link_ctl_t link,
    output mc_status_t   status,
    output logic         retrain_evt,
    output logic         timeout_evt,
    output logic         link_up_evt,
    output logic         link_down_evt
);

  // ===========================================================================
  // Nets between lanes and training
  // ===========================================================================

  logic                                tx_active;
  mc_width_e                           tx_width;
  logic      [Lanes-1:0]               tx_lane_en;
  logic      [Lanes-1:0][LaneIdxW-1:0] tx_lane_slot;
  logic                                train_valid;
  logic      [Lanes-1:0][   LaneW-1:0] train_word;
  logic                                train_take;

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
  // Training
  // ===========================================================================

  mc_train_tx #(
      .CFG(CFG)
  ) u_train (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .retrain_req    (retrain_req),
      .tx_active      (tx_active),
      .tx_width       (tx_width),
      .tx_lane_en     (tx_lane_en),
      .tx_lane_slot   (tx_lane_slot),
      .train_valid    (train_valid),
      .train_word     (train_word),
      .train_take     (train_take),
      .sb_train_valid (sb_train_valid),
      .sb_train       (sb_train),
      .sb_normal_valid(sb_normal_valid),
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

  a_ready_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> link.active);

endmodule
