// =============================================================================
// mc_train_send.sv : transmit lane map and training words
// =============================================================================

module mc_train_send
  import mc_pkg::*;
  import mc_lane_pkg::*;
(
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

    // Transmit lanes
    output logic                                tx_active,
    output mc_width_e                           tx_width,
    output logic      [Lanes-1:0]               tx_lane_en,
    output logic      [Lanes-1:0][LaneIdxW-1:0] tx_lane_slot,
    output logic                                train_valid,
    output logic      [Lanes-1:0][   LaneW-1:0] train_word,
    input  logic                                train_take,

    // To the state machine and status
    output logic      [Lanes-1:0] peer_rx_set,
    output mc_seq_t               peer_exp_now,
    output logic                  peer_width_ok,
    output mc_width_e             tx_width_next
);

  // ===========================================================================
  // Peer receive set
  // ===========================================================================

  mc_seq_t                 peer_exp;
  logic       [ Lanes-1:0] peer_set_now;
  logic       [CountW-1:0] train_count;
  mc_tx_map_t              tx_map;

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

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> tx_width != W_NONE);

  a_lanes_match_width :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> lane_count(
      tx_lane_en
  ) == CountLanesW'(width_words(
      tx_width
  )));

endmodule
