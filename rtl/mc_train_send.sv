// =============================================================================
// mc_train_send.sv : transmit lanes, lane map and training words
// =============================================================================

module mc_train_send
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

    // From the state machine
    input mc_train_state_e state,
    input mc_train_msg_t   msg,

    // Exchange message without request taken from the peer
    input logic                capture,
    input mc_seq_t             peer_exp_in,
    input logic    [Lanes-1:0] peer_lanes_in,

    // Flits from the framer
    input  logic  flit_valid,
    output logic  flit_ready,
    input  flit_t flit,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // To the state machine and status
    output logic      [Lanes-1:0] peer_rx_set,
    output mc_seq_t               peer_exp_now,
    output logic                  peer_width_ok,
    output mc_width_e             tx_width_next,
    output mc_width_e             tx_width
);

  // ===========================================================================
  // Peer receive set
  // ===========================================================================

  logic                                  tx_active;
  logic       [ Lanes-1:0]               tx_lane_en;
  logic       [ Lanes-1:0][LaneIdxW-1:0] tx_lane_slot;
  logic                                  train_valid;
  logic       [ Lanes-1:0][   LaneW-1:0] train_word;
  logic                                  train_take;

  mc_seq_t                               peer_exp;
  logic       [ Lanes-1:0]               peer_set_now;
  logic       [CountW-1:0]               train_count;
  mc_tx_map_t                            tx_map;

  // Transmit map from the set the peer receives
  assign tx_map = tx_map_of(peer_rx_set);
  assign tx_width_next = tx_map.width;

  assign peer_set_now = capture ? peer_lanes_in : peer_rx_set;
  assign peer_width_ok = width_of(peer_set_now) != W_NONE;
  assign peer_exp_now = capture ? peer_exp_in : peer_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_exp     <= '0;
      peer_rx_set  <= '0;
      tx_width     <= W_NONE;
      tx_lane_en   <= '0;
      tx_lane_slot <= '0;
    end else begin
      if (capture) begin
        peer_exp    <= peer_exp_in;
        peer_rx_set <= peer_lanes_in;
      end

      // Activation
      if (state == T_START) begin
        tx_width     <= tx_map.width;
        tx_lane_en   <= tx_map.lane_en;
        tx_lane_slot <= tx_map.lane_slot;
      end
    end
  end

  assign tx_active = state == T_ACTIVE;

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
  // Training words
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      train_word[p] = make_train_word(LaneIdxW'(p), train_count, msg);
    end
  end

  assign train_valid = state != T_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) train_count <= '0;
    else if (train_valid && train_take) train_count <= train_count + 1'b1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ready_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> tx_active);

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> tx_width != W_NONE);

  a_lanes_match_width :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> lane_count(
      tx_lane_en
  ) == CountLanesW'(width_words(
      tx_width
  )));

endmodule
