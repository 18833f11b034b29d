// =============================================================================
// mc_train_fsm.sv : training state machine and exchange handshake
// =============================================================================

module mc_train_fsm
  import mc_pkg::*;
  import mc_lane_pkg::*;
(
    input logic clk,
    // The assertions' disable iff reads as a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the link fields of the shared settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mc_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Round progress from the receiving half
    input mc_train_round_t round,
    input logic            round_clear,    // round state cleared
    input logic            clear_found,    // found flag after a round clear
    input logic            retrain_cause,  // besides the register request
    input logic            align_err,      // deskew overflow, one-cycle pulse
    input logic            peer_train,     // peer training word read this round
    input logic            peer_width_ok,
    input mc_seq_t         peer_exp_now,

    // Widths recorded at activation
    input mc_width_e tx_width_next,
    input mc_width_e rx_width_next,

    // Message fields sent by this side
    input mc_seq_t             exp_seq,
    input logic    [Lanes-1:0] rx_lanes,

    // Receive buffer sweep of the last initialization
    input logic init_hold,

    // State
    output mc_train_view_t view,
    output logic           go_active,
    output mc_train_msg_t  msg,
    output mc_link_state_e link_state,

    // Link control and events
    output mc_link_ctl_t link,
    output logic         retrain_evt,
    output logic         timeout_evt,
    output logic         link_up_evt,
    output logic         link_down_evt
);

  // ===========================================================================
  // Timers and state
  // ===========================================================================

  mc_train_state_e              state;
  logic                         quiet;
  logic                         discovered;
  logic                         attempt_over;
  logic            [QuietW-1:0] quiet_count;
  logic            [      23:0] attempt_timer;
  logic            [      23:0] attempt_limit;
  logic                         attempt_run;
  logic            [ HoldW-1:0] hold_count;
  logic                         retraining;
  logic                         align_owed;

  // Round state
  logic                         req;
  logic                         grant;
  logic                         peer_word;
  logic                         peer_ready_seen;
  logic                         init_pending;

  assign quiet = quiet_count != '0;
  assign attempt_run = state == T_WAIT || state == T_DISC || state == T_EXCH;
  assign attempt_over = (attempt_limit != '0) && (attempt_timer >= attempt_limit);

  assign view = '{
          state: state,
          quiet: quiet,
          discovered: discovered,
          attempt_over: attempt_over
      };

  // ===========================================================================
  // Exchange rules
  // ===========================================================================

  mc_exch_t exch;
  mc_exch_t exch_next;

  assign exch = '{
          req: req,
          grant: grant,
          peer_word: peer_word,
          ready: peer_ready_seen,
          init: init_pending
      };
  assign exch_next = exchange_next(
      exch,
      round.take,
      round.peer_req,
      round.peer_grant,
      round.peer_ready,
      state == T_EXCH && round.peer_run_full
  );

  // An initialization waits in Exchange until the receive buffer has closed
  // the packets of the one before, and a resume never waits
  assign go_active = (state == T_EXCH || round.take) && !exch_next.req && exch_next.peer_word &&
      exch_next.ready && peer_width_ok && !(exch_next.init && init_hold);

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= T_RESET;
      quiet_count     <= QuietW'(QuietCycles);
      attempt_timer   <= '0;
      attempt_limit   <= '0;
      hold_count      <= '0;
      retraining      <= 1'b0;
      align_owed      <= 1'b0;
      discovered      <= 1'b0;
      req             <= 1'b1;
      grant           <= 1'b0;
      peer_word       <= 1'b0;
      peer_ready_seen <= 1'b0;
      init_pending    <= 1'b1;
      link            <= '0;
      retrain_evt     <= 1'b0;
      timeout_evt     <= 1'b0;
      link_up_evt     <= 1'b0;
      link_down_evt   <= 1'b0;
    end else begin
      link.init     <= 1'b0;
      link.resume   <= 1'b0;
      retrain_evt   <= 1'b0;
      timeout_evt   <= 1'b0;
      link_up_evt   <= 1'b0;
      link_down_evt <= 1'b0;
      if (quiet_count != '0) quiet_count <= quiet_count - 1'b1;

      // The limit is taken while the timer is held at zero, so a write of
      // TRAIN_TIMEOUT never moves the end of an attempt already running.
      if (attempt_run) begin
        attempt_timer <= attempt_timer + 1'b1;
      end else begin
        attempt_timer <= '0;
        attempt_limit <= ctrl.train_timeout;
      end

      // Exchange rules
      req             <= exch_next.req;
      grant           <= exch_next.grant;
      peer_word       <= exch_next.peer_word;
      peer_ready_seen <= exch_next.ready;
      init_pending    <= exch_next.init;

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
          end else if (round.search_ok) begin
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
            link.peer_exp <= peer_exp_now;
          end else if (round.round_restart) begin
            state <= T_DISC;
          end else if (state == T_DISC) begin
            if (round.found) discovered <= 1'b1;
            if (round.exch_enter) state <= T_EXCH;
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
          end else if (ctrl.retrain_req || retrain_cause || align_owed) begin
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

      // Round start: clear the round state, keep the request and init flags.
      // A restart in the cycle the exchange completes is ignored, because the
      // side goes to Start and the Start word must still report ready.
      if (round_clear && !go_active) begin
        discovered      <= clear_found;
        grant           <= 1'b0;
        peer_word       <= 1'b0;
        peer_ready_seen <= 1'b0;
      end
      if (state != T_DISC && state != T_EXCH && state != T_START) begin
        discovered      <= 1'b0;
        grant           <= 1'b0;
        peer_word       <= 1'b0;
        peer_ready_seen <= 1'b0;
      end

      // An overflow as the exchange completes or in Start is held and retrains
      // the side in its first active cycle. The pulse is gone by then, and a
      // restart in these cycles would leave the peer waiting on the Start word.
      if (state == T_START) begin
        align_owed <= align_owed || align_err;
      end else begin
        align_owed <= align_err && go_active && (state == T_DISC || state == T_EXCH);
      end

      // Activation
      if (state == T_START) begin
        link.tx_width   <= tx_width_next;
        link.rx_width   <= rx_width_next;
        init_pending    <= 1'b0;
        discovered      <= 1'b0;
        grant           <= 1'b0;
        peer_word       <= 1'b0;
        peer_ready_seen <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Message sent in training and exchange words
  // ===========================================================================

  always_comb begin
    msg          = '0;
    msg.kind     = (state == T_EXCH || state == T_START) ? MSG_EXCHANGE : MSG_TRAIN;
    msg.rx_lanes = rx_lanes;
    msg.seen     = discovered && peer_train && state == T_DISC;
    msg.req      = req;
    msg.grant    = grant;
    msg.ready    = !req && peer_word;
    msg.exp_seq  = init_pending ? '0 : exp_seq;
  end

  assign link_state = link_state_of(state, retraining);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_init_xor_resume :
  assert property (@(posedge clk) disable iff (!rst_n) !(link.init && link.resume));

  a_pulse_before_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      link.init || link.resume |-> !link.active ##1 link.active);

  a_align_owed_retrains :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == T_ACTIVE && align_owed && ctrl.link_enable |=> state == T_RETRAIN);

  a_attempt_limit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) attempt_run |=> $stable(attempt_limit));

  a_no_active_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) state == T_START |-> !req && peer_word);

endmodule
