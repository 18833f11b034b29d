// =============================================================================
// mc_pkg.sv : shared configuration, formats and unit interfaces
// =============================================================================

package mc_pkg;

  // Each build and the proofs use their own subset of these constants
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned channels;          // credit-controlled channels
    int unsigned cred_bits;         // limit and consumed counter width
    int unsigned seq_bits;          // sequence number width
    int unsigned replay_entries;    // replay RAM depth
    int unsigned replay_window;     // flits outstanding at most
    int unsigned tx_cells;          // staging buffer cells
    int unsigned tx_banks;          // staging buffer banks
    int unsigned rx_cells;          // receive buffer cells
    int unsigned rx_banks;          // receive buffer banks
    int unsigned pack_queue_depth;  // records per packer input queue
    int unsigned rx_rec_fifo_depth; // receive record FIFO entries
    int unsigned lanes;             // physical lanes
    int unsigned deskew_words;      // skew absorbed per lane
    int unsigned marker_interval;   // flits between alignment markers
    int unsigned tx_resv_cells;     // staging cells reserved per channel
    int unsigned sideband;          // 1 in build B
  } mc_cfg_t;

  localparam mc_cfg_t CFG_A = '{
      channels:          256,
      cred_bits:         12,
      seq_bits:          10,
      replay_entries:    256,
      replay_window:     256,
      tx_cells:          1024,
      tx_banks:          8,
      rx_cells:          2048,
      rx_banks:          8,
      pack_queue_depth:  8,
      rx_rec_fifo_depth: 8,
      lanes:             8,
      deskew_words:      16,
      marker_interval:   4096,
      tx_resv_cells:     2,
      sideband:          0
  };

  localparam mc_cfg_t CFG_B = '{
      channels:          256,
      cred_bits:         12,
      seq_bits:          10,
      replay_entries:    512,
      replay_window:     511,
      tx_cells:          1024,
      tx_banks:          8,
      rx_cells:          2048,
      rx_banks:          8,
      pack_queue_depth:  8,
      rx_rec_fifo_depth: 8,
      lanes:             8,
      deskew_words:      16,
      marker_interval:   4096,
      tx_resv_cells:     2,
      sideband:          1
  };

  // Reduced size for layout and gate-level runs. Only the channel count is
  // cut, so the buffers keep the RAM and register file macros of the full
  // size. Channel numbers keep their link width, so traffic must stay on
  // channels below 16.
  localparam mc_cfg_t CFG_REDUCED = '{
      channels:          16,
      cred_bits:         12,
      seq_bits:          10,
      replay_entries:    256,
      replay_window:     256,
      tx_cells:          1024,
      tx_banks:          8,
      rx_cells:          2048,
      rx_banks:          8,
      pack_queue_depth:  8,
      rx_rec_fifo_depth: 8,
      lanes:             8,
      deskew_words:      16,
      marker_interval:   4096,
      tx_resv_cells:     2,
      sideband:          0
  };

  // Reduced size for the proofs of mc_txcred and mc_replay
  localparam mc_cfg_t CFG_FORMAL = '{
      channels:          4,
      cred_bits:         4,
      seq_bits:          4,
      replay_entries:    8,
      replay_window:     7,
      tx_cells:          16,
      tx_banks:          2,
      rx_cells:          16,
      rx_banks:          2,
      pack_queue_depth:  4,
      rx_rec_fifo_depth: 4,
      lanes:             8,
      deskew_words:      16,
      marker_interval:   64,
      tx_resv_cells:     2,
      sideband:          0
  };

  // ===========================================================================
  // Fixed widths of the link format
  // ===========================================================================

  localparam int unsigned ChanW       = 8;
  localparam int unsigned CredW       = 12;
  localparam int unsigned SeqW        = 10;
  localparam int unsigned LaneW       = 64;
  localparam int unsigned Lanes       = 8;
  localparam int unsigned FlitBytes   = 64;
  localparam int unsigned FlitW       = 512;
  localparam int unsigned HdrBytes    = 8;
  localparam int unsigned PayBytes    = 52;
  localparam int unsigned PayW        = PayBytes * 8;
  localparam int unsigned CrcBytes    = 4;
  localparam int unsigned CrcLo       = (HdrBytes + PayBytes) * 8;
  localparam int unsigned CellBytes   = 32;
  localparam int unsigned CellW       = CellBytes * 8;
  localparam int unsigned RecHdrBytes = 2;
  localparam int unsigned BeatBytes   = 64;
  localparam int unsigned BeatW       = BeatBytes * 8;

  typedef logic [ChanW-1:0] mc_chan_t;
  typedef logic [CredW-1:0] mc_limit_t;
  typedef logic [SeqW-1:0] mc_seq_t;
  typedef logic [FlitW-1:0] mc_flit_t;
  typedef logic [PayW-1:0] mc_payload_t;
  typedef logic [CellW-1:0] mc_cell_t;

  // ===========================================================================
  // Link header (flit bytes 0 to 7, byte k at bits 8k+7:8k)
  // ===========================================================================

  typedef enum logic [3:0] {
    FT_RSVD     = 4'h0,
    FT_IDLE     = 4'h1,
    FT_DATA     = 4'h2,
    FT_IDLE_NAK = 4'h5,
    FT_DATA_NAK = 4'h6,
    FT_TRAIN    = 4'hF
  } mc_ftype_e;

  localparam int unsigned FtDataBit = 1;
  localparam int unsigned FtNakBit  = 2;

  typedef struct packed {
    mc_limit_t limit;  // cumulative limit, low bits
    mc_chan_t  chan;
  } mc_cred_upd_t;

  // Credit of at least two and at least one cell, as {ge2, ge1}. A set top
  // bit is credit below zero, which has no cell either.
  function automatic logic [1:0] at_least(mc_limit_t value);
    return {!value[CredW-1] && (value[CredW-2:1] != '0), !value[CredW-1] && (value != '0)};
  endfunction

  typedef struct packed {
    mc_cred_upd_t cred1;  // bits 63:44
    mc_cred_upd_t cred0;  // bits 43:24
    mc_seq_t      ack;    // bits 23:14, next expected sequence
    mc_seq_t      seq;    // bits 13:4
    mc_ftype_e    ftype;  // bits 3:0
  } mc_link_hdr_t;

  // ===========================================================================
  // Record header (two bytes, first byte in the low bits)
  // ===========================================================================

  typedef struct packed {
    mc_chan_t   chan;    // byte 1
    logic [4:0] len_m1;  // byte 0 bits 7:3, data bytes minus one
    logic       cls;     // latency class
    logic       eop;
    logic       sop;
  } mc_rec_hdr_t;

  // Release record: SOP set, EOP clear, len_m1 below 31, returns len_m1 + 1
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rec_is_release(mc_rec_hdr_t hdr);
    return hdr.sop && !hdr.eop && (hdr.len_m1 != 5'd31);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A zero first header byte marks padding to the end of the flit
  function automatic logic rec_is_pad(logic [7:0] first_byte);
    return first_byte == 8'h00;
  endfunction

  // ===========================================================================
  // Transmit path interfaces
  // ===========================================================================

  // A staged record: one cell of the staging buffer
  typedef struct packed {
    mc_rec_hdr_t hdr;
    mc_cell_t    data;  // byte 0 at bits 7:0
  } mc_record_t;

  // Scheduler grant, registered one cycle ahead of the staging read
  typedef struct packed {
    mc_chan_t   chan;
    logic       two;      // burst of two records
    logic       lat;      // packer latency queue, else bulk queue
    logic       rel;      // emit a release record instead of reading
    logic [4:0] rel_m1;   // release count minus one
  } mc_grant_t;

  // Records from the staging buffer (or bypass) into the packer queues
  typedef struct packed {
    logic             lat;    // target queue
    logic [1:0]       valid;  // rec[0] precedes rec[1]
    mc_record_t [1:0] rec;
  } mc_rec_pair_t;

  // Bypass request from the staging buffer for an empty channel
  typedef struct packed {
    mc_chan_t chan;
    logic     two;
    logic     lat;
  } mc_bypass_req_t;

  // Replay output to the framer
  typedef struct packed {
    logic        data;     // data flit, else idle
    mc_seq_t     seq;      // data: own sequence; idle: next to assign
    mc_payload_t payload;  // zero for idle
  } mc_txflit_t;

  // ===========================================================================
  // Return structure: peer acknowledge, NAK and credit updates
  // ===========================================================================

  typedef struct packed {
    logic               valid;       // a good header (or frame) arrived
    logic               nak;         // go-back-N from ack
    mc_seq_t            ack;         // peer's next expected sequence
    logic [1:0]         cred_valid;
    mc_cred_upd_t [1:0] cred;
  } mc_ret_t;

  // ===========================================================================
  // Build B sideband frame (64 bits, sent from bit 0 up, four bits per edge)
  // ===========================================================================

  typedef enum logic [3:0] {
    SB_NONE   = 4'h0,  // never sent, an all-zero frame is not a frame
    SB_CRED0  = 4'h1,  // acknowledge only
    SB_CRED1  = 4'h2,  // acknowledge and cred0
    SB_CRED2  = 4'h3,  // acknowledge, cred0 and cred1
    SB_TRAIN  = 4'h8   // training exchange, body as mc_sb_train_t
  } mc_sb_type_e;

  // Frame body, bits 55:4 between the type and the CRC-8
  typedef struct packed {
    logic         rsvd;   // bit 55, zero
    mc_cred_upd_t cred1;  // bits 54:35
    mc_cred_upd_t cred0;  // bits 34:15
    mc_seq_t      ack;    // bits 14:5, next expected sequence
    logic         nak;    // bit 4
  } mc_sb_body_t;

  typedef struct packed {
    logic [7:0]  crc;    // bits 63:56, CRC-8 of bits 55:0
    mc_sb_body_t body;
    mc_sb_type_e ftype;  // bits 3:0
  } mc_sb_frame_t;

  // Training frame body, overlaying mc_sb_body_t in frames of type SB_TRAIN.
  // The low 28 bits hold the exchange message in the layout of the training
  // word message, so both directions share one set of handshake rules.
  typedef struct packed {
    logic [27:0] rsvd;      // bits 55:28, zero
    mc_seq_t     exp_seq;   // bits 27:18, next expected sequence (E)
    logic        ready;     // bit 17
    logic        grant;     // bit 16
    logic        req;       // bit 15
    logic        seen;      // bit 14
    logic [7:0]  rx_lanes;  // bits 13:6, transmit lanes received in order
    logic [1:0]  kind;      // bits 5:4, 0 training, 1 exchange
  } mc_sb_train_t;

  localparam int unsigned SbFrameW = 64;
  localparam int unsigned SbBodyW  = 52;
  localparam int unsigned SbWires  = 4;
  localparam logic [7:0]  SbCrcPoly = 8'h07;

  // ===========================================================================
  // Receive path interfaces
  // ===========================================================================

  // Credit events from the receive buffer to mc_credgen
  typedef struct packed {
    logic [1:0]           recv_valid;  // one cell received each
    mc_chan_t [1:0]       recv_chan;
    logic [1:0]           recv_disc;   // received and discarded, takes no cell
    logic [1:0]           free_valid;  // one cell freed each
    mc_chan_t [1:0]       free_chan;
    logic                 rel_valid;   // release record
    mc_chan_t             rel_chan;
    logic [5:0]           rel_count;   // 1 to 31
  } mc_rx_evt_t;

  // ===========================================================================
  // Link control between mc_train and the protocol units
  // ===========================================================================

  typedef enum logic [2:0] {
    LS_RESET    = 3'd0,
    LS_WAIT_PHY = 3'd1,
    LS_DISCOVER = 3'd2,
    LS_EXCHANGE = 3'd3,
    LS_ACTIVE   = 3'd4,
    LS_RETRAIN  = 3'd5,
    LS_DOWN     = 3'd6
  } mc_link_state_e;

  typedef enum logic [1:0] {
    W_NONE = 2'd0,
    W_X2   = 2'd1,
    W_X4   = 2'd2,
    W_X8   = 2'd3
  } mc_width_e;

  typedef struct packed {
    logic      active;    // flits flow
    logic      init;      // one-cycle pulse: counters to zero, pipelines flushed
    logic      resume;    // one-cycle pulse: go-back-N from peer_exp
    mc_seq_t   peer_exp;  // peer's expected sequence from the exchange
    mc_width_e tx_width;
    mc_width_e rx_width;
  } mc_link_ctl_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Per-channel tables, owned by the unit that uses them
  typedef enum logic [1:0] {
    TBL_RESV    = 2'd0,  // mc_credgen, receive reservation in cells
    TBL_CAP     = 2'd1,  // mc_credgen, borrow cap in cells
    TBL_QUANTUM = 2'd2,  // mc_sched, DRR quantum in bytes
    TBL_QUOTA   = 2'd3   // mc_txbuf, shared staging cells at most
  } mc_tbl_e;

  typedef struct packed {
    logic        wr;
    logic        rd;     // read data one cycle later
    mc_tbl_e     tbl;
    mc_chan_t    chan;
    logic [15:0] wdata;
  } mc_tbl_req_t;

  // Global settings from mc_csr
  typedef struct packed {
    logic        link_enable;
    logic        retrain_req;     // one-cycle pulse
    logic [15:0] replay_timer;    // cycles
    logic [15:0] nak_timer;       // cycles
    logic [7:0]  replay_limit;    // replays without progress
    logic [23:0] train_timeout;   // cycles
    logic [3:0]  share_shift;
    logic [3:0]  tx_share_shift;  // staging share is free shared cells >> this
    logic [15:0] release_idle;    // cycles
    logic [11:0] release_floor;   // credits kept by an idle channel
    logic [7:0]  marker_err_limit;
  } mc_ctrl_t;

  // Event pulses counted and logged by mc_csr
  typedef struct packed {
    logic flit_tx;
    logic data_tx;
    logic flit_rx;
    logic crc_err;
    logic seq_err;
    logic nak_tx;
    logic nak_rx;
    logic replay;
    logic replay_limit;
    logic retrain;
    logic rec_drop;
    mc_chan_t rec_drop_chan;  // channel of the record rec_drop reports
    logic marker_err;
    logic tkeep_err;
    logic train_timeout;
    logic link_up;
    logic link_down;
    logic data_rx;        // data flit accepted in sequence
  } mc_event_t;

  // Link status reported to mc_csr
  typedef struct packed {
    mc_link_state_e state;
    mc_width_e      tx_width;
    mc_width_e      rx_width;
    logic [7:0]     tx_lanes;     // physical lanes the peer receives
    logic [7:0]     rx_lanes;     // physical lanes received here
    logic [23:0]    rx_lane_map;  // logical lane of physical lane i at 3i+2:3i
  } mc_status_t;

  // Half of build B that a register block serves
  typedef enum logic [1:0] {
    HALF_BOTH = 2'd0,  // build A
    HALF_TX   = 2'd1,  // mc_top_tx
    HALF_RX   = 2'd2   // mc_top_rx
  } mc_half_e;

  // Beat seen at an AXI4-Stream port, counted per channel
  typedef struct packed {
    logic                 valid;  // transfer in this cycle
    mc_chan_t             chan;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    logic                 aborted;  // TUSER bit 1 on the output
  } mc_stat_beat_t;

  // Channel statistics counters
  typedef enum logic [2:0] {
    STAT_TX_PACKETS = 3'd0,
    STAT_TX_BYTES   = 3'd1,
    STAT_RX_PACKETS = 3'd2,
    STAT_RX_BYTES   = 3'd3,
    STAT_RX_ABORTS  = 3'd4
  } mc_stat_e;

  localparam int unsigned StatCounters = 5;
  localparam int unsigned StatPktW     = 48;
  localparam int unsigned StatByteW    = 56;
  localparam int unsigned StatRowW     = 3 * StatPktW + 2 * StatByteW;

  // Software read of one channel counter, held until answered
  typedef struct packed {
    mc_chan_t chan;
    mc_stat_e counter;
    logic     clear;  // clear the counter with the read
  } mc_stat_req_t;

  // Clear command, in effect in the cycle it is valid
  typedef struct packed {
    logic     valid;
    logic     all;
    mc_chan_t chan;
  } mc_stat_clr_t;

  // Reset values of the registers
  localparam logic [15:0] DefReplayTimer   = 16'd640;
  localparam logic [15:0] DefNakTimer      = 16'd512;
  localparam logic [7:0]  DefReplayLimit   = 8'd8;
  localparam logic [23:0] DefTrainTimeout  = 24'd65536;
  localparam logic [3:0]  DefShareShift    = 4'd0;
  localparam logic [3:0]  DefTxShareShift  = 4'd2;
  localparam logic [15:0] DefReleaseIdle   = 16'd1024;
  localparam logic [11:0] DefReleaseFloor  = 12'd16;
  localparam logic [7:0]  DefMarkerErrLim  = 8'd4;
  localparam logic [15:0] DefResvCells     = 16'd4;
  localparam logic [15:0] DefCapCells      = 16'd512;
  localparam logic [15:0] DefQuantumBytes  = 16'd256;
  localparam logic [15:0] DefQuotaCells    = 16'd512;

  /* verilator lint_on UNUSEDPARAM */

endpackage
