// =============================================================================
// mc_train_rx.sv : build B training of the receiving end
// =============================================================================

module mc_train_rx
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
    input mc_seq_t  exp_seq,
    input logic     phy_rx_ready,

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

    // Sideband training frames to the transmitting end
    output logic         sb_train_en,
    output mc_sb_train_t sb_train,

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

  localparam int unsigned GoodRun = 16;  // training words that qualify a lane
  localparam int unsigned SettleCycles = 64;  // stable lane set before alignment
  localparam int unsigned AlignAhead = 32;  // columns between observed and target word
  localparam int unsigned AlignWait = 256;  // cycles allowed for alignment
  localparam int unsigned PeerFlits = 8;  // flit slots that show an active peer
  localparam int unsigned QuietCycles = 1024;  // receive quiet time after reset
  localparam int unsigned DownHold = 64;  // cycles held down after a timeout
  localparam int unsigned AckSettle = 32;  // training frames kept after activation
  localparam int unsigned MinLanes = 2;

  localparam int unsigned RunW = $clog2(GoodRun + 1);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned WaitW = $clog2(AlignWait + 1);
  localparam int unsigned FlitsW = $clog2(PeerFlits + 1);
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned HoldW = $clog2(DownHold + 1);
  localparam int unsigned SettleAckW = $clog2(AckSettle + 1);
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

  typedef enum logic [1:0] {
    D_QUALIFY = 2'd0,
    D_ALIGN   = 2'd1,
    D_IDENT   = 2'd2,
    D_DONE    = 2'd3
  } disc_step_e;

  // ===========================================================================
  // Lane sets and maps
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

  state_e                                    state;
  disc_step_e                                step;
  logic                                      quiet;
  logic       [    QuietW-1:0]               quiet_count;
  logic       [          23:0]               attempt_timer;
  logic       [     HoldW-1:0]               hold_count;
  logic                                      retraining;

  // Round state
  logic                                      discovered;
  logic                                      req;
  logic                                      grant;
  logic                                      peer_word;
  logic                                      peer_ready;
  logic                                      init_pending;
  logic       [SettleAckW-1:0]               ack_settle;

  // Discovery
  logic       [     Lanes-1:0][    RunW-1:0] good_run;
  logic       [     Lanes-1:0]               good;
  logic       [     Lanes-1:0]               good_prev;
  logic       [   SettleW-1:0]               settle;
  logic       [     WaitW-1:0]               align_wait;
  logic       [     Lanes-1:0][LaneIdxW-1:0] rx_tx_lane;
  logic       [     Lanes-1:0]               rx_good;
  logic       [     Lanes-1:0]               rx_peer_set;
  logic       [    FlitsW-1:0]               flit_run;

  // Identification of the lanes in use
  logic       [     Lanes-1:0]               ident_set;
  mc_width_e                                 ident_width;
  logic       [     Lanes-1:0][LaneIdxW-1:0] ident_phys;
  logic       [     Lanes-1:0]               ident_used;
  logic       [     Lanes-1:0][LaneIdxW-1:0] tx_of_slot;

  always_comb begin
    int unsigned k;
    ident_set = '0;
    for (int r = 0; r < Lanes; r++) begin
      if (lanes_used[r]) ident_set[rx_tx_lane[r]] = 1'b1;
    end
    ident_width = width_of(ident_set);

    k           = 0;
    tx_of_slot  = '0;
    for (int t = 0; t < Lanes; t++) begin
      if (ident_set[t]) begin
        tx_of_slot[k[LaneIdxW-1:0]] = LaneIdxW'(t);
        k++;
      end
    end

    ident_phys = '0;
    ident_used = '0;
    for (int s = 0; s < Lanes; s++) begin
      for (int r = 0; r < Lanes; r++) begin
        if (lanes_used[r] && rx_tx_lane[r] == tx_of_slot[s]) ident_phys[s] = LaneIdxW'(r);
      end
      if (s < int'(width_words(ident_width))) ident_used[ident_phys[s]] = 1'b1;
    end
  end

  // ===========================================================================
  // Lane qualification
  // ===========================================================================

  logic [LaneIdxW-1:0] first_good;
  logic [Lanes-1:0][LaneIdxW-1:0] word_lane;
  logic [Lanes-1:0][CountW-1:0] word_count;

  // Lane and count fields of each received word
  always_comb begin
    for (int r = 0; r < Lanes; r++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      mc_train_word_t fields;
      /* verilator lint_on UNUSEDSIGNAL */
      fields        = lane_word[r];
      word_lane[r]  = fields.lane;
      word_count[r] = fields.count;
    end
  end

  always_comb begin
    for (int r = 0; r < Lanes; r++) good[r] = good_run[r] == RunW'(GoodRun);
    first_good = '0;
    for (int r = Lanes - 1; r >= 0; r--) begin
      if (good[r]) first_good = LaneIdxW'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_run   <= '0;
      rx_tx_lane <= '0;
    end else begin
      for (int r = 0; r < Lanes; r++) begin
        if (!lane_lock[r]) good_run[r] <= '0;
        else if (lane_valid[r]) begin
          if (!lane_train[r]) good_run[r] <= '0;
          else if (!good[r]) good_run[r] <= good_run[r] + 1'b1;
        end
        if (lane_train[r] && state != T_ACTIVE) rx_tx_lane[r] <= word_lane[r];
      end
    end
  end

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

  logic req_next;
  logic grant_next;
  logic peer_word_next;
  logic ready_next;
  logic init_next;
  logic take_exchange;
  logic go_active;
  logic new_round;

  assign take_exchange = msg_valid && msg.kind == MSG_EXCHANGE &&
      (state == T_EXCH || (state == T_DISC && step == D_DONE));

  always_comb begin
    req_next = req;
    grant_next = grant;
    peer_word_next = peer_word;
    ready_next = peer_ready;
    init_next = init_pending;
    if (take_exchange) begin
      if (msg.grant && req) begin
        req_next = 1'b0;
        peer_word_next = 1'b0;
        ready_next = 1'b0;
      end
      if (msg.req) begin
        init_next = 1'b1;
        grant_next = 1'b1;
        peer_word_next = 1'b0;
        ready_next = 1'b0;
      end else begin
        grant_next = 1'b0;
        peer_word_next = 1'b1;
        if (msg.ready) ready_next = 1'b1;
      end
    end else if (state == T_EXCH && !req && peer_word && flit_run == FlitsW'(PeerFlits)) begin
      ready_next = 1'b1;
    end
  end

  // The transmitting end reports no lanes, its width is chosen here
  assign go_active = (state == T_EXCH || take_exchange) && !req_next && peer_word_next &&
      ready_next;

  assign new_round = state == T_EXCH && msg_valid && msg.kind == MSG_TRAIN && !msg.seen;

  logic ident_ok;
  logic round_restart;

  assign ident_ok = (lane_count(ident_set) == lane_count(lanes_used)) && (ident_width != W_NONE);

  // ===========================================================================
  // Retrain causes
  // ===========================================================================

  logic lane_lost;
  logic lock_ok;
  logic retrain_cause;
  logic attempt_over;

  assign lane_lost = (lanes_used & ~lane_lock) != '0;
  assign lock_ok = lane_count(lane_lock) >= CountLanesW'(MinLanes);
  assign retrain_cause = ctrl.retrain_req || marker_fail || align_err ||
      lane_lost || !phy_rx_ready || (train_col && !slot_benign);
  assign attempt_over = (ctrl.train_timeout != '0) && (attempt_timer >= ctrl.train_timeout);
  assign round_restart = (state == T_DISC || state == T_EXCH) &&
      (new_round || (step == D_DONE && (lane_lost || align_err)));

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= T_RESET;
      step          <= D_QUALIFY;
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
      ack_settle    <= '0;
      good_prev     <= '0;
      settle        <= '0;
      align_wait    <= '0;
      align_start   <= 1'b0;
      align_count   <= '0;
      lanes_used    <= '0;
      rx_good       <= '0;
      rx_peer_set   <= '0;
      rx_width      <= W_NONE;
      lane_phys     <= '0;
      flit_run      <= '0;
      link          <= '0;
      retrain_evt   <= 1'b0;
      timeout_evt   <= 1'b0;
      link_up_evt   <= 1'b0;
      link_down_evt <= 1'b0;
    end else begin
      align_start   <= 1'b0;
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
      req          <= req_next;
      grant        <= grant_next;
      peer_word    <= peer_word_next;
      peer_ready   <= ready_next;
      init_pending <= init_next;
      // Training frames continue while the acknowledge synchronizer of the
      // sideband loads E, which jumps to zero at link.init.
      if (state == T_START) ack_settle <= SettleAckW'(AckSettle);
      else if (ack_settle != '0) ack_settle <= ack_settle - 1'b1;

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
          end else if (!quiet && phy_rx_ready && lock_ok) begin
            state      <= T_DISC;
            step       <= D_QUALIFY;
            lanes_used <= '0;
          end
        end

        // -----------------------------------------------------------------
        T_DISC, T_EXCH: begin
          if (!ctrl.link_enable) begin
            state      <= T_DOWN;
            lanes_used <= '0;
          end else if (attempt_over) begin
            timeout_evt <= 1'b1;
            hold_count  <= HoldW'(DownHold);
            state       <= T_DOWN;
            lanes_used  <= '0;
          end else if (go_active) begin
            state       <= T_START;
            link.init   <= init_next;
            link.resume <= !init_next;
          end else if (round_restart) begin
            state      <= T_DISC;
            step       <= D_QUALIFY;
            lanes_used <= '0;
          end else if (state == T_DISC) begin
            case (step)
              D_QUALIFY: begin
                good_prev <= good;
                if (good != good_prev || lane_count(good) < CountLanesW'(MinLanes)) settle <= '0;
                else if (settle != SettleW'(SettleCycles)) settle <= settle + 1'b1;
                else if (lane_train[first_good]) begin
                  align_start <= 1'b1;
                  align_count <= word_count[first_good] + CountW'(AlignAhead);
                  lanes_used  <= good;
                  align_wait  <= '0;
                  step        <= D_ALIGN;
                end
              end
              D_ALIGN: begin
                align_wait <= align_wait + 1'b1;
                if (align_err || align_wait == WaitW'(AlignWait)) begin
                  settle     <= '0;
                  step       <= D_QUALIFY;
                  lanes_used <= '0;
                end else if (align_wait != '0 && aligned) begin
                  step <= D_IDENT;
                end
              end
              D_IDENT: begin
                // Two lanes naming one transmit lane cannot be mapped
                if (!ident_ok) begin
                  settle     <= '0;
                  step       <= D_QUALIFY;
                  lanes_used <= '0;
                end else begin
                  discovered  <= 1'b1;
                  rx_good     <= lanes_used;
                  rx_peer_set <= ident_set;
                  rx_width    <= ident_width;
                  lane_phys   <= ident_phys;
                  lanes_used  <= ident_used;
                  step        <= D_DONE;
                end
              end
              default: begin
                if (msg_valid && (msg.kind == MSG_EXCHANGE || msg.seen)) state <= T_EXCH;
              end
            endcase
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
            lanes_used    <= '0;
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
          state      <= T_DISC;
          step       <= D_QUALIFY;
          lanes_used <= '0;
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
        link.tx_width <= W_NONE;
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

  assign rx_active = state == T_ACTIVE;
  assign flit_en   = (state == T_DISC && step == D_DONE) || state == T_EXCH ||
      state == T_START || state == T_ACTIVE;

  // ===========================================================================
  // Sideband training frames
  // ===========================================================================

  // While the acknowledge settles the frames repeat the last exchange
  // message, which an active peer ignores.
  always_comb begin
    sb_train          = '0;
    sb_train.rx_lanes = rx_peer_set;
    if (state == T_ACTIVE) begin
      sb_train.kind    = 2'(MSG_EXCHANGE);
      sb_train.ready   = 1'b1;
      sb_train.exp_seq = exp_seq;
    end else begin
      sb_train.kind    = (state == T_EXCH || state == T_START) ? 2'(MSG_EXCHANGE) : 2'(MSG_TRAIN);
      sb_train.seen    = discovered && state == T_DISC;
      sb_train.req     = req;
      sb_train.grant   = grant;
      sb_train.ready   = !req && peer_word;
      sb_train.exp_seq = init_pending ? '0 : exp_seq;
    end
  end

  assign sb_train_en = state != T_ACTIVE || ack_settle != '0;

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    status          = '0;
    status.rx_width = rx_width;
    status.rx_lanes = rx_good;
    for (int k = 0; k < Lanes; k++) begin
      if (k < int'(width_words(rx_width))) begin
        status.rx_lane_map[LaneIdxW*lane_phys[k]+:LaneIdxW] = LaneIdxW'(k);
      end
    end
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
  assert property (@(posedge clk) disable iff (!rst_n) link.active |-> link.rx_width != W_NONE);

  a_frames_until_active :
  assert property (@(posedge clk) disable iff (!rst_n) !link.active |-> sb_train_en);

  a_no_active_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) state == T_START |-> !req && peer_word);

  a_align_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) align_start |=> !align_start);

endmodule
