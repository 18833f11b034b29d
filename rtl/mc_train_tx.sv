// =============================================================================
// mc_train_tx.sv : build B training of the transmitting end
// =============================================================================

module mc_train_tx
  import mc_pkg::*;
  import mc_lane_pkg::*;
#(
    // Training does not depend on the configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter mc_cfg_t CFG = CFG_B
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
    input logic     retrain_req,

    // Transmit lanes
    output logic                                tx_active,
    output mc_width_e                           tx_width,
    output logic      [Lanes-1:0]               tx_lane_en,
    output logic      [Lanes-1:0][LaneIdxW-1:0] tx_lane_slot,
    output logic                                train_valid,
    output logic      [Lanes-1:0][   LaneW-1:0] train_word,
    input  logic                                train_take,

    // Sideband frames from the receiving end
    input logic         sb_train_valid,
    // Only the message fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mc_sb_train_t sb_train,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         sb_normal_valid,

    // Link control and status
    output mc_link_ctl_t link,
    output mc_status_t   status,
    output logic         retrain_evt,
    output logic         timeout_evt,
    output logic         link_up_evt,
    output logic         link_down_evt
);

  // ===========================================================================
  // Timers and thresholds
  // ===========================================================================

  localparam int unsigned PeerFrames = 2;  // normal frames that show an active peer
  localparam int unsigned QuietCycles = 1024;  // receive quiet time after reset
  localparam int unsigned DownHold = 64;  // cycles held down after a timeout
  localparam int unsigned MinLanes = 2;

  localparam int unsigned FramesW = $clog2(PeerFrames + 1);
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned HoldW = $clog2(DownHold + 1);
  localparam int unsigned CountLanesW = $clog2(Lanes + 1);

  typedef enum logic [2:0] {
    T_RESET   = 3'd0,
    T_WAIT    = 3'd1,
    T_DISC    = 3'd2,
    T_EXCH    = 3'd3,
    T_START   = 3'd4,
    T_ACTIVE  = 3'd5,
    T_RETRAIN = 3'd6,
    T_DOWN    = 3'd7
  } state_e;

  // ===========================================================================
  // Lane sets
  // ===========================================================================

  function automatic logic [CountLanesW-1:0] lane_count(logic [Lanes-1:0] set);
    logic [CountLanesW-1:0] n;
    n = '0;
    for (int i = 0; i < Lanes; i++) n = n + CountLanesW'(set[i]);
    return n;
  endfunction

  // x8 needs every lane, x4 and x2 take the lowest healthy lanes
  function automatic mc_width_e width_of(logic [Lanes-1:0] set);
    logic [CountLanesW-1:0] n;
    n = lane_count(set);
    if (n == CountLanesW'(Lanes)) return W_X8;
    if (n >= CountLanesW'(Lanes / 2)) return W_X4;
    if (n >= CountLanesW'(MinLanes)) return W_X2;
    return W_NONE;
  endfunction

  state_e                                state;
  logic      [ QuietW-1:0]               quiet_count;
  logic      [       23:0]               attempt_timer;
  logic      [  HoldW-1:0]               hold_count;
  logic                                  retraining;

  // Round state
  logic                                  discovered;
  logic                                  req;
  logic                                  grant;
  logic                                  peer_word;
  logic                                  peer_ready;
  logic                                  init_pending;
  mc_seq_t                               peer_exp;
  logic      [  Lanes-1:0]               peer_rx_set;
  logic      [FramesW-1:0]               frame_run;
  logic      [ CountW-1:0]               train_count;

  // Transmit map from the set the peer receives
  mc_width_e                             tx_width_next;
  logic      [  Lanes-1:0]               tx_en_next;
  logic      [  Lanes-1:0][LaneIdxW-1:0] tx_slot_next;

  always_comb begin
    int unsigned k;
    tx_width_next = width_of(peer_rx_set);
    tx_en_next    = '0;
    tx_slot_next  = '0;
    k             = 0;
    for (int p = 0; p < Lanes; p++) begin
      if (peer_rx_set[p] && k < width_words(tx_width_next)) begin
        tx_en_next[p]   = 1'b1;
        tx_slot_next[p] = LaneIdxW'(k);
        k++;
      end
    end
  end

  // ===========================================================================
  // Received messages
  // ===========================================================================

  logic msg_valid;
  logic msg_exch;
  logic msg_benign;
  logic quiet;

  assign quiet      = quiet_count != '0;
  assign msg_valid  = sb_train_valid && !quiet;
  assign msg_exch   = sb_train.kind == 2'(MSG_EXCHANGE);

  // Trailing exchange frames of the round just finished are harmless
  assign msg_benign = msg_exch && sb_train.ready && !sb_train.req;

  // ===========================================================================
  // Exchange rules
  // ===========================================================================

  logic req_next;
  logic grant_next;
  logic peer_word_next;
  logic ready_next;
  logic init_next;
  logic take_exchange;
  logic go_active;
  logic new_round;

  assign take_exchange = msg_valid && msg_exch &&
      (state == T_EXCH || (state == T_DISC && discovered));

  always_comb begin
    req_next       = req;
    grant_next     = grant;
    peer_word_next = peer_word;
    ready_next     = peer_ready;
    init_next      = init_pending;
    if (take_exchange) begin
      if (sb_train.grant && req) begin
        req_next       = 1'b0;
        peer_word_next = 1'b0;
        ready_next     = 1'b0;
      end
      if (sb_train.req) begin
        init_next      = 1'b1;
        grant_next     = 1'b1;
        peer_word_next = 1'b0;
        ready_next     = 1'b0;
      end else begin
        grant_next     = 1'b0;
        peer_word_next = 1'b1;
        if (sb_train.ready) ready_next = 1'b1;
      end
    end else if (state == T_EXCH && !req && peer_word && frame_run == FramesW'(PeerFrames)) begin
      ready_next = 1'b1;
    end
  end

  logic [Lanes-1:0] peer_set_now;
  logic             peer_width_ok;

  assign peer_set_now = (take_exchange && !sb_train.req) ? sb_train.rx_lanes : peer_rx_set;
  assign peer_width_ok = width_of(peer_set_now) != W_NONE;
  assign go_active     = (state == T_EXCH || take_exchange) && !req_next && peer_word_next &&
      ready_next && peer_width_ok;

  assign new_round = state == T_EXCH && msg_valid && !msg_exch && !sb_train.seen;

  // ===========================================================================
  // Retrain causes
  // ===========================================================================

  logic retrain_cause;
  logic attempt_over;

  assign retrain_cause = ctrl.retrain_req || retrain_req || (msg_valid && !msg_benign);
  assign attempt_over  = (ctrl.train_timeout != '0) && (attempt_timer >= ctrl.train_timeout);

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= T_RESET;
      quiet_count   <= QuietW'(QuietCycles);
      attempt_timer <= '0;
      hold_count    <= '0;
      retraining    <= 1'b0;
      discovered    <= 1'b0;
      req           <= 1'b1;
      grant         <= 1'b0;
      peer_word     <= 1'b0;
      peer_ready    <= 1'b0;
      init_pending  <= 1'b1;
      peer_exp      <= '0;
      peer_rx_set   <= '0;
      tx_width      <= W_NONE;
      tx_lane_en    <= '0;
      tx_lane_slot  <= '0;
      frame_run     <= '0;
      link          <= '0;
      retrain_evt   <= 1'b0;
      timeout_evt   <= 1'b0;
      link_up_evt   <= 1'b0;
      link_down_evt <= 1'b0;
    end else begin
      link.init     <= 1'b0;
      link.resume   <= 1'b0;
      retrain_evt   <= 1'b0;
      timeout_evt   <= 1'b0;
      link_up_evt   <= 1'b0;
      link_down_evt <= 1'b0;
      if (quiet_count != '0) quiet_count <= quiet_count - 1'b1;

      // Attempt timer
      if (state == T_WAIT || state == T_DISC || state == T_EXCH) begin
        attempt_timer <= attempt_timer + 1'b1;
      end else begin
        attempt_timer <= '0;
      end

      // Normal frames in a row while exchanging
      if (state != T_EXCH || sb_train_valid) frame_run <= '0;
      else if (sb_normal_valid && frame_run != FramesW'(PeerFrames)) frame_run <= frame_run + 1'b1;

      // Exchange rules
      req          <= req_next;
      grant        <= grant_next;
      peer_word    <= peer_word_next;
      peer_ready   <= ready_next;
      init_pending <= init_next;
      if (take_exchange && !sb_train.req) begin
        peer_exp    <= sb_train.exp_seq;
        peer_rx_set <= sb_train.rx_lanes;
      end

      case (state)
        // -----------------------------------------------------------------
        T_RESET: begin
          state <= ctrl.link_enable ? T_WAIT : T_DOWN;
        end

        // -----------------------------------------------------------------
        T_WAIT: begin
          if (!ctrl.link_enable) state <= T_DOWN;
          else if (attempt_over) begin
            timeout_evt <= 1'b1;
            hold_count  <= HoldW'(DownHold);
            state       <= T_DOWN;
          end else if (!quiet) begin
            state <= T_DISC;
          end
        end

        // -----------------------------------------------------------------
        T_DISC, T_EXCH: begin
          if (!ctrl.link_enable) begin
            state <= T_DOWN;
          end else if (attempt_over) begin
            timeout_evt <= 1'b1;
            hold_count  <= HoldW'(DownHold);
            state       <= T_DOWN;
          end else if (go_active) begin
            state         <= T_START;
            link.init     <= init_next;
            link.resume   <= !init_next;
            link.peer_exp <= (take_exchange && !sb_train.req) ? sb_train.exp_seq : peer_exp;
          end else if (new_round) begin
            state <= T_DISC;
          end else if (state == T_DISC && msg_valid) begin
            // Exchange frames count only after a training frame of the round
            if (!discovered) discovered <= !msg_exch;
            else if (msg_exch || sb_train.seen) state <= T_EXCH;
          end
        end

        // -----------------------------------------------------------------
        T_START: begin
          state       <= T_ACTIVE;
          link.active <= 1'b1;
          link_up_evt <= 1'b1;
          retraining  <= 1'b0;
        end

        // -----------------------------------------------------------------
        T_ACTIVE: begin
          if (!ctrl.link_enable) begin
            state         <= T_DOWN;
            link.active   <= 1'b0;
            link_down_evt <= 1'b1;
            hold_count    <= '0;
          end else if (retrain_cause) begin
            state         <= T_RETRAIN;
            link.active   <= 1'b0;
            link_down_evt <= 1'b1;
            retrain_evt   <= 1'b1;
            retraining    <= 1'b1;
          end
        end

        // -----------------------------------------------------------------
        T_RETRAIN: begin
          state <= T_DISC;
        end

        // -----------------------------------------------------------------
        default: begin
          if (hold_count != '0) hold_count <= hold_count - 1'b1;
          else if (ctrl.link_enable) state <= T_WAIT;
        end
      endcase

      // Round start: clear the round state, keep the request and init flags
      if (new_round && !go_active) begin
        discovered <= 1'b1;
        grant      <= 1'b0;
        peer_word  <= 1'b0;
        peer_ready <= 1'b0;
      end
      if (state != T_DISC && state != T_EXCH && state != T_START) begin
        discovered <= 1'b0;
        grant      <= 1'b0;
        peer_word  <= 1'b0;
        peer_ready <= 1'b0;
      end

      // Activation
      if (state == T_START) begin
        tx_width      <= tx_width_next;
        tx_lane_en    <= tx_en_next;
        tx_lane_slot  <= tx_slot_next;
        link.tx_width <= tx_width_next;
        link.rx_width <= W_NONE;
        init_pending  <= 1'b0;
        discovered    <= 1'b0;
        grant         <= 1'b0;
        peer_word     <= 1'b0;
        peer_ready    <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lane control
  // ===========================================================================

  assign tx_active = state == T_ACTIVE;

  // ===========================================================================
  // Training words
  // ===========================================================================

  // This end receives no lanes, so rx_lanes and exp are sent as zero
  mc_train_msg_t tx_msg;

  always_comb begin
    tx_msg       = '0;
    tx_msg.kind  = (state == T_EXCH || state == T_START) ? MSG_EXCHANGE : MSG_TRAIN;
    tx_msg.seen  = discovered && state == T_DISC;
    tx_msg.req   = req;
    tx_msg.grant = grant;
    tx_msg.ready = !req && peer_word;
    for (int p = 0; p < Lanes; p++) begin
      train_word[p] = make_train_word(LaneIdxW'(p), train_count, tx_msg);
    end
  end

  assign train_valid = state != T_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) train_count <= '0;
    else if (train_valid && train_take) train_count <= train_count + 1'b1;
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    status          = '0;
    status.tx_width = tx_width;
    status.tx_lanes = peer_rx_set;
    case (state)
      T_RESET:         status.state = LS_RESET;
      T_WAIT:          status.state = LS_WAIT_PHY;
      T_DISC:          status.state = retraining ? LS_RETRAIN : LS_DISCOVER;
      T_EXCH, T_START: status.state = LS_EXCHANGE;
      T_ACTIVE:        status.state = LS_ACTIVE;
      T_RETRAIN:       status.state = LS_RETRAIN;
      default:         status.state = LS_DOWN;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_init_xor_resume :
  assert property (@(posedge clk) disable iff (!rst_n) !(link.init && link.resume));

  a_pulse_before_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      link.init || link.resume |-> !link.active ##1 link.active);

  a_active_width :
  assert property (@(posedge clk) disable iff (!rst_n) link.active |-> link.tx_width != W_NONE);

  a_no_active_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) state == T_START |-> !req && peer_word);

  a_quiet_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !take_exchange && !new_round);

endmodule
