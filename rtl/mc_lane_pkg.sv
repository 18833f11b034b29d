// =============================================================================
// mc_lane_pkg.sv : training word, marker and exchange formats
// =============================================================================

package mc_lane_pkg;

  import mc_pkg::*;

  // ===========================================================================
  // Widths and fixed values
  // ===========================================================================

  localparam int unsigned LaneIdxW = $clog2(Lanes);
  localparam int unsigned PatternW = 12;
  localparam int unsigned CountW = 8;
  localparam int unsigned CheckW = 8;
  localparam int unsigned CheckedW = LaneW - CheckW;
  localparam int unsigned PhaseW = 2;

  localparam logic [PatternW-1:0] TrainPattern = 12'hA5C;
  localparam logic [PatternW-1:0] MarkerPattern = 12'h3C9;
  localparam logic [CheckW-1:0] CheckPoly = 8'h07;

  // ===========================================================================
  // Exchange message carried in every training word
  // ===========================================================================

  typedef enum logic [1:0] {
    MSG_TRAIN    = 2'd0,
    MSG_EXCHANGE = 2'd1,
    MSG_RSVD2    = 2'd2,
    MSG_RSVD3    = 2'd3
  } mc_msg_kind_e;

  typedef struct packed {
    logic [3:0]   rsvd;
    mc_seq_t      exp_seq;   // next expected receive sequence (E)
    logic         ready;     // no own request and a peer word without request seen
    logic         grant;     // peer request received, counters initialized
    logic         req;       // initialization requested since reset
    logic         seen;      // a peer training word arrived in this round
    logic [7:0]   rx_lanes;  // peer transmit lanes received in good order
    mc_msg_kind_e kind;
  } mc_train_msg_t;

  // ===========================================================================
  // Training word and alignment marker (one lane word each)
  // ===========================================================================

  typedef struct packed {
    logic [CheckW-1:0]   check;    // CRC-8 of bits 55:0
    mc_train_msg_t       msg;      // zero in a marker
    logic [CountW-1:0]   count;    // training column number, zero in a marker
    logic                rsvd;
    logic [LaneIdxW-1:0] lane;     // physical lane (training) or logical lane (marker)
    logic [PatternW-1:0] pattern;
    mc_ftype_e           ftype;    // always FT_TRAIN
  } mc_train_word_t;

  // ===========================================================================
  // Check field
  // ===========================================================================

  // CRC-8 with polynomial x^8 + x^2 + x + 1, zero preset, bit 55 first
  function automatic logic [CheckW-1:0] check_of(logic [CheckedW-1:0] bits);
    logic [CheckW-1:0] crc;
    logic              feedback;
    crc = '0;
    for (int i = CheckedW - 1; i >= 0; i--) begin
      feedback = crc[CheckW-1] ^ bits[i];
      crc      = {crc[CheckW-2:0], 1'b0} ^ (feedback ? CheckPoly : '0);
    end
    return crc;
  endfunction

  function automatic logic check_ok(logic [LaneW-1:0] word);
    return word[LaneW-1-:CheckW] == check_of(word[CheckedW-1:0]);
  endfunction

  // ===========================================================================
  // Builders and classifiers
  // ===========================================================================

  function automatic logic [LaneW-1:0] make_train_word(
      logic [LaneIdxW-1:0] lane, logic [CountW-1:0] count, mc_train_msg_t msg);
    mc_train_word_t word;
    word         = '0;
    word.ftype   = FT_TRAIN;
    word.pattern = TrainPattern;
    word.lane    = lane;
    word.count   = count;
    word.msg     = msg;
    word.check   = check_of(word[CheckedW-1:0]);
    return word;
  endfunction

  function automatic logic [LaneW-1:0] make_marker(logic [LaneIdxW-1:0] lane);
    mc_train_word_t word;
    word         = '0;
    word.ftype   = FT_TRAIN;
    word.pattern = MarkerPattern;
    word.lane    = lane;
    word.check   = check_of(word[CheckedW-1:0]);
    return word;
  endfunction

  // Each classifier reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_train_word(logic [LaneW-1:0] word);
    mc_train_word_t fields;
    fields = word;
    return fields.ftype == FT_TRAIN && fields.pattern == TrainPattern && !fields.rsvd && check_ok(
        word
    );
  endfunction

  // Lane number is compared by the receiver against the logical slot
  function automatic logic is_marker_word(logic [LaneW-1:0] word);
    mc_train_word_t fields;
    fields = word;
    return fields.ftype == FT_TRAIN && fields.pattern == MarkerPattern &&
        fields.count == '0 && fields.msg == '0 && !fields.rsvd && check_ok(
        word
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Width helpers
  // ===========================================================================

  // Words per column and columns per flit at each width
  function automatic int unsigned width_words(mc_width_e width);
    case (width)
      W_X8:    return 8;
      W_X4:    return 4;
      W_X2:    return 2;
      default: return 0;
    endcase
  endfunction

  function automatic logic [PhaseW-1:0] last_phase(mc_width_e width);
    case (width)
      W_X4:    return 2'd1;
      W_X2:    return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // ===========================================================================
  // Training states, timers and lane sets
  // ===========================================================================

  localparam int unsigned MinLanes = 2;
  localparam int unsigned QuietCycles = 1024;  // receive quiet time after reset
  localparam int unsigned DownHold = 64;  // cycles held down after a timeout

  localparam int unsigned CountLanesW = $clog2(Lanes + 1);
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned HoldW = $clog2(DownHold + 1);

  typedef enum logic [2:0] {
    T_RESET   = 3'd0,
    T_WAIT    = 3'd1,
    T_DISC    = 3'd2,
    T_EXCH    = 3'd3,
    T_START   = 3'd4,
    T_ACTIVE  = 3'd5,
    T_RETRAIN = 3'd6,
    T_DOWN    = 3'd7
  } mc_train_state_e;

  function automatic mc_link_state_e link_state_of(mc_train_state_e state, logic retraining);
    case (state)
      T_RESET:         return LS_RESET;
      T_WAIT:          return LS_WAIT_PHY;
      T_DISC:          return retraining ? LS_RETRAIN : LS_DISCOVER;
      T_EXCH, T_START: return LS_EXCHANGE;
      T_ACTIVE:        return LS_ACTIVE;
      T_RETRAIN:       return LS_RETRAIN;
      default:         return LS_DOWN;
    endcase
  endfunction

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

  // Logical lane of each physical lane in use, LaneIdxW bits a lane
  function automatic logic [Lanes*LaneIdxW-1:0] lane_map_of(
      mc_width_e width, logic [Lanes-1:0][LaneIdxW-1:0] lane_phys);
    logic [Lanes*LaneIdxW-1:0] map;
    map = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (k < int'(width_words(width))) map[LaneIdxW*lane_phys[k]+:LaneIdxW] = LaneIdxW'(k);
    end
    return map;
  endfunction

  // ===========================================================================
  // Transmit lane map
  // ===========================================================================

  typedef struct packed {
    mc_width_e                      width;
    logic [Lanes-1:0]               lane_en;
    logic [Lanes-1:0][LaneIdxW-1:0] lane_slot;
  } mc_tx_map_t;

  // Lanes the peer receives fill the slots in order up to the width
  function automatic mc_tx_map_t tx_map_of(logic [Lanes-1:0] peer_set);
    mc_tx_map_t  map;
    int unsigned k;
    map       = '0;
    map.width = width_of(peer_set);
    k         = 0;
    for (int p = 0; p < Lanes; p++) begin
      if (peer_set[p] && k < width_words(map.width)) begin
        map.lane_en[p]   = 1'b1;
        map.lane_slot[p] = LaneIdxW'(k);
        k++;
      end
    end
    return map;
  endfunction

  // ===========================================================================
  // Initialization handshake
  // ===========================================================================

  typedef struct packed {
    logic req;        // own initialization request outstanding
    logic grant;      // peer request received, counters initialized
    logic peer_word;  // peer word without request seen
    logic ready;      // peer reported ready
    logic init;       // counters start from zero at activation
  } mc_exch_t;

  // Flags after one exchange message, or after a run of peer flits
  function automatic mc_exch_t exchange_next(mc_exch_t now, logic take, logic peer_req,
                                             logic peer_grant, logic peer_ready, logic settled);
    mc_exch_t next;
    next = now;
    if (take) begin
      if (peer_grant && now.req) begin
        next.req       = 1'b0;
        next.peer_word = 1'b0;
        next.ready     = 1'b0;
      end
      if (peer_req) begin
        next.init      = 1'b1;
        next.grant     = 1'b1;
        next.peer_word = 1'b0;
        next.ready     = 1'b0;
      end else begin
        next.grant     = 1'b0;
        next.peer_word = 1'b1;
        if (peer_ready) next.ready = 1'b1;
      end
    end else if (settled && !now.req && now.peer_word) begin
      next.ready = 1'b1;
    end
    return next;
  endfunction

  // ===========================================================================
  // Training state machine and its halves
  // ===========================================================================

  // State machine outputs that the halves read, all from flops
  typedef struct packed {
    mc_train_state_e state;
    logic            quiet;
    logic            discovered;    // peer seen in this round
    logic            attempt_over;  // attempt timer past its limit
  } mc_train_view_t;

  // Round progress and the peer message, from the receiving half
  typedef struct packed {
    logic search_ok;      // Wait PHY may move to Discover
    logic found;          // peer seen in Discover
    logic exch_enter;     // Discover moves to Exchange
    logic round_restart;  // Discover or Exchange starts a new round
    logic take;           // exchange message taken
    logic peer_req;
    logic peer_grant;
    logic peer_ready;
    logic peer_run_full;  // run of peer flits or frames without training
  } mc_train_round_t;

endpackage
