// =============================================================================
// tb_train_side.sv : one link end with framer and checker stubs
// =============================================================================

module tb_train_side
  import mc_pkg::*;
#(
    parameter mc_cfg_t     CFG  = CFG_A,
    parameter int unsigned SIDE = 0
) (
    input logic     clk,
    input logic     rst_n,
    input mc_ctrl_t ctrl,
    input logic     replay_retrain,

    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,
    input  logic [Lanes*LaneW-1:0] phy_rx_data,
    input  logic [      Lanes-1:0] phy_rx_valid,
    input  logic [      Lanes-1:0] phy_rx_lock,
    input  logic                   phy_rx_ready,

    output mc_link_ctl_t link,
    output mc_status_t   status,
    output mc_seq_t      exp_seq,
    output int unsigned  inits,
    output int unsigned  resumes,
    output int unsigned  ups,
    output int unsigned  downs,
    output int unsigned  retrains,
    output int unsigned  timeouts,
    output int unsigned  marker_errs,
    output int unsigned  marker_cuts,
    output int unsigned  data_rx
);

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  logic     flit_valid;
  logic     flit_ready;
  mc_flit_t flit;
  logic     rx_flit_valid;
  mc_flit_t rx_flit;
  logic     marker_err_evt;
  logic     retrain_evt;
  logic     timeout_evt;
  logic     link_up_evt;
  logic     link_down_evt;

  mc_link_phy #(
      .CFG(CFG)
  ) u_link_phy (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .flit_valid    (flit_valid),
      .flit_ready    (flit_ready),
      .flit          (flit),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_ready  (phy_tx_ready),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lock   (phy_rx_lock),
      .phy_rx_ready  (phy_rx_ready),
      .rx_flit_valid (rx_flit_valid),
      .rx_flit       (rx_flit),
      .exp_seq       (exp_seq),
      .retrain_req   (replay_retrain),
      .init_hold     (1'b0),
      .link          (link),
      .status        (status),
      .marker_err_evt(marker_err_evt),
      .retrain_evt   (retrain_evt),
      .timeout_evt   (timeout_evt),
      .link_up_evt   (link_up_evt),
      .link_down_evt (link_down_evt)
  );

  // ===========================================================================
  // Flit contents: header on lane 0, payload derived from the sequence
  // ===========================================================================

  function automatic mc_flit_t make_flit(int unsigned side, bit data, mc_seq_t seq);
    column_t words;
    for (int j = 1; j < Lanes; j++) begin
      words[j] = {8'(side), 14'(seq), 10'(j), 8'(~seq), 14'(seq * 3 + j), 10'(j)};
    end
    // Training and marker look-alikes in the payload of every eighth flit
    if (seq[2:0] == 3'd5) begin
      for (int j = 1; j < Lanes; j++) words[j] = tb_lane_fmt::tb_train(j, 3, 28'h0);
    end
    if (seq[2:0] == 3'd6) begin
      for (int j = 1; j < Lanes; j++) words[j] = tb_lane_fmt::tb_marker(j);
    end
    words[0] = {36'h0, seq, 4'h0, seq, data ? FT_DATA : FT_IDLE};
    return words;
  endfunction

  // ===========================================================================
  // Framer stub: go-back to the peer's expected sequence on resume
  // ===========================================================================

  mc_seq_t next_seq;
  bit      peer_live;

  assign flit_valid = link.active && !link.init && !link.resume;
  assign flit       = make_flit(SIDE, peer_live, next_seq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq  <= '0;
      peer_live <= 0;
    end else if (link.init) begin
      next_seq  <= '0;
      peer_live <= 0;
    end else if (link.resume) begin
      next_seq  <= link.peer_exp;
      peer_live <= 0;
    end else begin
      if (flit_valid && flit_ready && peer_live) next_seq <= next_seq + 1'b1;
      // Data starts once the peer is known to receive
      if (link.active && rx_flit_valid) peer_live <= 1;
      if (!link.active) peer_live <= 0;
    end
  end

  // ===========================================================================
  // Receive checker: every data flit in sequence, intact
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_seq <= '0;
      data_rx <= 0;
    end else if (link.init) begin
      exp_seq <= '0;
    end else if (rx_flit_valid) begin
      column_t words;
      mc_seq_t seq;
      words = rx_flit;
      seq   = words[0][13:4];
      if (!link.active) $fatal(1, "side %0d: flit delivered while not active", SIDE);
      if (words[0][3:0] == FT_DATA) begin
        if (seq != exp_seq) $fatal(1, "side %0d: data flit %0d, expected %0d", SIDE, seq, exp_seq);
        if (rx_flit != make_flit(1 - SIDE, 1, seq))
          $fatal(1, "side %0d: flit %0d corrupted: %h", SIDE, seq, rx_flit);
        exp_seq <= exp_seq + 1'b1;
        data_rx <= data_rx + 1;
      end else if (words[0][3:0] != FT_IDLE) begin
        $fatal(1, "side %0d: bad flit type %h", SIDE, words[0][3:0]);
      end
    end
  end

  // ===========================================================================
  // Round progress only after a peer training word of the round
  // ===========================================================================

  // A training word of the peer must have reached the receive lanes since
  // this end was last active before it sends seen, enters Exchange or sends an
  // exchange word. Flit payloads that look like training words and round
  // restarts only make the check looser.
  localparam int KindTrain = 0;
  localparam int KindExch = 1;

  bit peer_heard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_heard <= 0;
    end else begin
      column_t rx_words;
      column_t tx_words;
      bit      heard;
      bit      tx_open;
      int      tx_kind;
      rx_words = phy_rx_data;
      tx_words = phy_tx_data;
      heard    = peer_heard;
      for (int r = 0; r < Lanes; r++) begin
        if (phy_rx_valid[r] && tb_lane_fmt::tb_kind(rx_words[r]) == KindTrain) heard = 1;
      end

      tx_open = !link.active && phy_tx_valid && phy_tx_ready && !peer_heard;
      tx_kind = tb_lane_fmt::tb_kind(tx_words[0]);
      if (tx_open && tx_kind == KindTrain && tx_words[0][tb_lane_fmt::TbSeenBit])
        $fatal(1, "side %0d: training word with seen set before a peer training word of the round",
               SIDE);
      if (tx_open && tx_kind == KindExch)
        $fatal(1, "side %0d: exchange word sent before a peer training word of the round", SIDE);
      if (status.state == LS_EXCHANGE && !peer_heard)
        $fatal(1, "side %0d: Exchange entered before a peer training word of the round", SIDE);

      peer_heard <= heard && !link.active;
    end
  end

  // ===========================================================================
  // Marker errors on the peer's retrain cut
  // ===========================================================================

  // The peer's first training column can fall in a marker slot. It counts one
  // marker error, and the training column after it retrains this end (Lanes
  // chapter, section 5.3). Such errors are counted apart.
  localparam int unsigned CutWait = 8;

  bit          cut_pending;
  int unsigned cut_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_cuts <= 0;
      cut_pending <= 0;
      cut_age     <= 0;
    end else if (marker_err_evt) begin
      cut_pending <= 1;
      cut_age     <= 0;
    end else if (cut_pending) begin
      if (u_link_phy.u_receive.train_col) begin
        marker_cuts <= marker_cuts + 1;
        cut_pending <= 0;
      end else if (rx_flit_valid || cut_age == CutWait) begin
        cut_pending <= 0;
      end else begin
        cut_age <= cut_age + 1;
      end
    end
  end

  // ===========================================================================
  // Event counts
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inits       <= 0;
      resumes     <= 0;
      ups         <= 0;
      downs       <= 0;
      retrains    <= 0;
      timeouts    <= 0;
      marker_errs <= 0;
    end else begin
      if (link.init) inits <= inits + 1;
      if (link.resume) resumes <= resumes + 1;
      if (link_up_evt) ups <= ups + 1;
      if (link_down_evt) downs <= downs + 1;
      if (retrain_evt) retrains <= retrains + 1;
      if (timeout_evt) timeouts <= timeouts + 1;
      if (marker_err_evt) marker_errs <= marker_errs + 1;
      if (link.init && link.resume) $fatal(1, "side %0d: init and resume together", SIDE);
      if ((link.init || link.resume) && link.active)
        $fatal(1, "side %0d: init or resume while already active", SIDE);
    end
  end

endmodule
