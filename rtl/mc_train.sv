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
  // Timers and state
  // ===========================================================================

  localparam int unsigned PeerFlits = 8;  // flit slots that show an active peer
  localparam int unsigned FlitsW = $clog2(PeerFlits + 1);

  mc_train_state_e              state;
  logic                         quiet;
  logic            [QuietW-1:0] quiet_count;
  logic            [      23:0] attempt_timer;
  logic            [ HoldW-1:0] hold_count;
  logic                         retraining;

  // Round state
  logic                         discovered;
  logic                         req;
  logic                         grant;
  logic                         peer_word;
  logic                         peer_ready;
  logic                         init_pending;
  mc_seq_t                      peer_exp;
  logic            [ Lanes-1:0] peer_rx_set;
  logic            [FlitsW-1:0] flit_run;
  logic            [CountW-1:0] train_count;
  mc_tx_map_t                   tx_map;

  // Transmit map from the set the peer receives
  assign tx_map = tx_map_of(peer_rx_set);

  // ===========================================================================
  // Lane discovery
  // ===========================================================================

  logic             disc_restart;
  logic             disc_release;
  logic             disc_advance;
  logic             disc_done;
  logic             disc_found;
  logic [Lanes-1:0] rx_good;
  logic [Lanes-1:0] rx_peer_set;
  logic             lane_lost;
  logic             lock_ok;

  mc_train_disc u_disc (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (disc_restart),
      .release_lanes(disc_release),
      .advance      (disc_advance),
      .active       (state == T_ACTIVE),
      .lane_word    (lane_word),
      .lane_valid   (lane_valid),
      .lane_train   (lane_train),
      .lane_lock    (lane_lock),
      .align_start  (align_start),
      .align_count  (align_count),
      .lanes_used   (lanes_used),
      .aligned      (aligned),
      .align_err    (align_err),
      .rx_width     (rx_width),
      .lane_phys    (lane_phys),
      .done         (disc_done),
      .found        (disc_found),
      .rx_good      (rx_good),
      .rx_peer_set  (rx_peer_set),
      .lane_lost    (lane_lost),
      .lock_ok      (lock_ok)
  );

  // ===========================================================================
  // Received messages
  // ===========================================================================

  // Messages are read from deskewed training slots, never from a single lane.
  // An active side then sees the trailing words of the round in the same order
  // as the words it went active on, whatever the skew.

  // Only the message fields of a slot word are read here
  /* verilator lint_off UNUSEDSIGNAL */
  mc_train_word_t msg_word;
  mc_train_msg_t  msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           msg_valid;
  logic           slot_benign;
  logic           peer_flit;

  assign msg_word = train_slot_word;
  assign msg = msg_word.msg;
  assign msg_valid = !quiet && discovered && train_col;

  // Trailing exchange words of the round just finished are harmless
  assign slot_benign = msg.kind == MSG_EXCHANGE && msg.ready && !msg.req;

  assign peer_flit = slot_valid && (slot_type == FT_IDLE || slot_type == FT_DATA ||
                                    slot_type == FT_IDLE_NAK || slot_type == FT_DATA_NAK);

  // ===========================================================================
  // Exchange rules
  // ===========================================================================

  mc_exch_t exch;
  mc_exch_t exch_next;
  logic     take_exchange;
  logic     go_active;
  logic     new_round;

  assign take_exchange = msg_valid && msg.kind == MSG_EXCHANGE &&
      (state == T_EXCH || (state == T_DISC && disc_done));

  assign exch = '{
          req: req,
          grant: grant,
          peer_word: peer_word,
          ready: peer_ready,
          init: init_pending
      };
  assign exch_next = exchange_next(
      exch,
      take_exchange,
      msg.req,
      msg.grant,
      msg.ready,
      state == T_EXCH && flit_run == FlitsW'(PeerFlits)
  );

  logic [Lanes-1:0] peer_set_now;
  logic             peer_width_ok;

  assign peer_set_now = (take_exchange && !msg.req) ? msg.rx_lanes : peer_rx_set;
  assign peer_width_ok = width_of(peer_set_now) != W_NONE;
  assign go_active     = (state == T_EXCH || take_exchange) && !exch_next.req && exch_next.peer_word &&
      exch_next.ready && peer_width_ok;

  assign new_round = state == T_EXCH && msg_valid && msg.kind == MSG_TRAIN && !msg.seen;

  // ===========================================================================
  // Retrain causes
  // ===========================================================================

  logic round_restart;
  logic retrain_cause;
  logic attempt_over;
  logic round_live;
  logic search_ok;

  assign retrain_cause = ctrl.retrain_req || retrain_req || marker_fail || align_err ||
      lane_lost || !phy_rx_ready || (train_col && !slot_benign);
  assign attempt_over = (ctrl.train_timeout != '0) && (attempt_timer >= ctrl.train_timeout);
  assign round_restart = (state == T_DISC || state == T_EXCH) &&
      (new_round || (disc_done && (lane_lost || align_err)));

  // Discovery follows the state machine below, in its order of priority
  assign round_live = (state == T_DISC || state == T_EXCH) && ctrl.link_enable && !attempt_over;
  assign search_ok = !quiet && phy_rx_ready && lock_ok;
  assign disc_restart = (state == T_WAIT && ctrl.link_enable && !attempt_over && search_ok) ||
      (round_live && !go_active && round_restart) || state == T_RETRAIN;
  assign disc_release = ((state == T_DISC || state == T_EXCH) && !round_live) ||
      (state == T_ACTIVE && !ctrl.link_enable);
  assign disc_advance = state == T_DISC && round_live && !go_active && !round_restart;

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
      flit_run      <= '0;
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

      // Peer flit run while exchanging
      if (state != T_EXCH || train_col || (slot_valid && !peer_flit)) flit_run <= '0;
      else if (peer_flit && flit_run != FlitsW'(PeerFlits)) flit_run <= flit_run + 1'b1;

      // Exchange rules
      req          <= exch_next.req;
      grant        <= exch_next.grant;
      peer_word    <= exch_next.peer_word;
      peer_ready   <= exch_next.ready;
      init_pending <= exch_next.init;
      if (take_exchange && !msg.req) begin
        peer_exp    <= msg.exp_seq;
        peer_rx_set <= msg.rx_lanes;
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
          end else if (search_ok) begin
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
            link.init     <= exch_next.init;
            link.resume   <= !exch_next.init;
            link.peer_exp <= (take_exchange && !msg.req) ? msg.exp_seq : peer_exp;
          end else if (round_restart) begin
            state <= T_DISC;
          end else if (state == T_DISC) begin
            if (disc_found) discovered <= 1'b1;
            if (disc_done && msg_valid && (msg.kind == MSG_EXCHANGE || msg.seen)) state <= T_EXCH;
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
      if (round_restart) begin
        discovered <= 1'b0;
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
        tx_width      <= tx_map.width;
        tx_lane_en    <= tx_map.lane_en;
        tx_lane_slot  <= tx_map.lane_slot;
        link.tx_width <= tx_map.width;
        link.rx_width <= rx_width;
        init_pending  <= 1'b0;
        discovered    <= 1'b0;
        grant         <= 1'b0;
        peer_word     <= 1'b0;
        peer_ready    <= 1'b0;
      end
    end
  end

  assign quiet = quiet_count != '0;

  // ===========================================================================
  // Lane control
  // ===========================================================================

  assign tx_active = state == T_ACTIVE;
  assign rx_active = state == T_ACTIVE;
  assign flit_en   = (state == T_DISC && disc_done) || state == T_EXCH ||
      state == T_START || state == T_ACTIVE;

  // ===========================================================================
  // Training words
  // ===========================================================================

  mc_train_msg_t tx_msg;

  always_comb begin
    tx_msg          = '0;
    tx_msg.kind     = (state == T_EXCH || state == T_START) ? MSG_EXCHANGE : MSG_TRAIN;
    tx_msg.rx_lanes = rx_peer_set;
    tx_msg.seen     = discovered && state == T_DISC;
    tx_msg.req      = req;
    tx_msg.grant    = grant;
    tx_msg.ready    = !req && peer_word;
    tx_msg.exp_seq  = init_pending ? '0 : exp_seq;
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
    status             = '0;
    status.state       = link_state_of(state, retraining);
    status.tx_width    = tx_width;
    status.rx_width    = rx_width;
    status.tx_lanes    = peer_rx_set;
    status.rx_lanes    = rx_good;
    status.rx_lane_map = lane_map_of(rx_width, lane_phys);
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
  assert property (@(posedge clk) disable iff (!rst_n)
      link.active |-> link.tx_width != W_NONE && link.rx_width != W_NONE);

  a_no_active_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) state == T_START |-> !req && peer_word);

endmodule
