// =============================================================================
// tb_trainb_rx_end.sv : receiving end with a sequence checker
// =============================================================================

module tb_trainb_rx_end
  import mc_pkg::*;
  import tb_trainb_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B
) (
    input logic     clk,
    input logic     rst_n,
    input mc_ctrl_t ctrl,

    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,

    output logic         sb_train_en,
    output mc_sb_train_t sb_train,

    output mc_link_ctl_t link,
    output mc_status_t   status,
    output mc_seq_t      exp_seq,
    output int unsigned  inits,
    output int unsigned  resumes,
    output int unsigned  ups,
    output int unsigned  retrains,
    output int unsigned  timeouts,
    output int unsigned  marker_errs,
    output int unsigned  data_rx
);

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  logic     rx_flit_valid;
  mc_flit_t rx_flit;
  logic     marker_err_evt;
  logic     retrain_evt;
  logic     timeout_evt;
  logic     link_up_evt;
  logic     link_down_evt;

  mc_link_phy_rx #(
      .CFG(CFG)
  ) u_link_phy (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lock   (phy_rx_lock),
      .phy_rx_ready  (1'b1),
      .init_hold     (1'b0),
      .rx_flit_valid (rx_flit_valid),
      .rx_flit       (rx_flit),
      .sb_train_en   (sb_train_en),
      .sb_train      (sb_train),
      .exp_seq       (exp_seq),
      .link          (link),
      .status        (status),
      .marker_err_evt(marker_err_evt),
      .retrain_evt   (retrain_evt),
      .timeout_evt   (timeout_evt),
      .link_up_evt   (link_up_evt),
      .link_down_evt (link_down_evt)
  );

  // ===========================================================================
  // Checker: every data flit in sequence and intact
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
      if (!link.active) $fatal(1, "rx end: flit delivered while not active");
      if (words[0][3:0] == FT_DATA) begin
        if (seq != exp_seq) $fatal(1, "rx end: data flit %0d, expected %0d", seq, exp_seq);
        if (rx_flit != tb_trainb_flit(1, seq)) $fatal(1, "rx end: flit %0d corrupted", seq);
        exp_seq <= exp_seq + 1'b1;
        data_rx <= data_rx + 1;
      end else if (words[0][3:0] != FT_IDLE) begin
        $fatal(1, "rx end: bad flit type %h", words[0][3:0]);
      end
    end
  end

  // Frames carry the exchange message layout of the training words
  always @(posedge clk) begin
    if (rst_n && sb_train.rsvd != '0) $fatal(1, "rx end: reserved training bits set");
    if (rst_n && !link.active && !sb_train_en) $fatal(1, "rx end: normal frames while not active");
  end

  // ===========================================================================
  // Seen and exchange only after a training word of the transmitting end
  // ===========================================================================

  // A training word of the peer must have reached the receive lanes since
  // this end was last active. Flit payloads carry training word look-alikes
  // with column count 3 and a zero message, which are skipped. A real
  // training word of that form comes once in 256 columns on a lane, so
  // skipping it delays the flag by at most one word.
  bit peer_heard;

  function automatic bit flit_look_alike(logic [LaneW-1:0] word);
    return word == tb_lane_fmt::tb_train(int'(word[18:16]), 3, 28'h0);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_heard <= 0;
    end else begin
      column_t rx_words;
      bit      heard;
      rx_words = phy_rx_data;
      heard    = peer_heard;
      for (int r = 0; r < Lanes; r++) begin
        if (phy_rx_valid[r] && tb_lane_fmt::tb_kind(rx_words[r]) == 0 &&
            !flit_look_alike(rx_words[r]))
          heard = 1;
      end
      if (!link.active && !peer_heard) begin
        if (sb_train_en && sb_train.kind == 2'd0 && sb_train.seen)
          $fatal(1, "rx end: training frame with seen set before a training word of the round");
        if (sb_train_en && sb_train.kind == 2'd1)
          $fatal(1, "rx end: exchange frame before a training word of the round");
        if (status.state == LS_EXCHANGE)
          $fatal(1, "rx end: Exchange before a training word of the round");
      end
      peer_heard <= heard && !link.active;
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
      retrains    <= 0;
      timeouts    <= 0;
      marker_errs <= 0;
    end else begin
      if (link.init) inits <= inits + 1;
      if (link.resume) resumes <= resumes + 1;
      if (link_up_evt) ups <= ups + 1;
      if (retrain_evt) retrains <= retrains + 1;
      if (timeout_evt) timeouts <= timeouts + 1;
      if (marker_err_evt) marker_errs <= marker_errs + 1;
      if (link.init && link.resume) $fatal(1, "rx end: init and resume together");
      if ((link.init || link.resume) && link.active) $fatal(1, "rx end: pulse while active");
      if (link_down_evt != (!link.active && $past(link.active)))
        $fatal(1, "rx end: link_down_evt without a falling active");
    end
  end

endmodule
