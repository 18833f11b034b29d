// =============================================================================
// tb_trainb_tx_end.sv : transmitting end with a framer stub
// =============================================================================

module tb_trainb_tx_end
  import mc_pkg::*;
  import tb_trainb_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B
) (
    input logic     clk,
    input logic     rst_n,
    input mc_ctrl_t ctrl,
    input logic     replay_retrain,

    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    input logic         sb_train_valid,
    input mc_sb_train_t sb_train,
    input logic         sb_normal_valid,

    output mc_link_ctl_t link,
    output mc_status_t   status,
    output int unsigned  inits,
    output int unsigned  resumes,
    output int unsigned  ups,
    output int unsigned  retrains,
    output int unsigned  timeouts,
    output int unsigned  data_tx
);

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  logic     flit_valid;
  logic     flit_ready;
  mc_flit_t flit;
  logic     retrain_evt;
  logic     timeout_evt;
  logic     link_up_evt;
  logic     link_down_evt;

  mc_link_phy_tx #(
      .CFG(CFG)
  ) u_link_phy (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .flit_valid     (flit_valid),
      .flit_ready     (flit_ready),
      .flit           (flit),
      .phy_tx_data    (phy_tx_data),
      .phy_tx_valid   (phy_tx_valid),
      .phy_tx_ready   (phy_tx_ready),
      .sb_train_valid (sb_train_valid),
      .sb_train       (sb_train),
      .sb_normal_valid(sb_normal_valid),
      .retrain_req    (replay_retrain),
      .link           (link),
      .status         (status),
      .retrain_evt    (retrain_evt),
      .timeout_evt    (timeout_evt),
      .link_up_evt    (link_up_evt),
      .link_down_evt  (link_down_evt)
  );

  // ===========================================================================
  // Framer stub: numbered flits, back to the peer's E on resume
  // ===========================================================================

  mc_seq_t next_seq;
  bit      peer_live;

  assign flit_valid = link.active && !link.init && !link.resume;
  assign flit       = tb_trainb_flit(peer_live, next_seq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq  <= '0;
      peer_live <= 0;
      data_tx   <= 0;
    end else if (link.init) begin
      next_seq  <= '0;
      peer_live <= 0;
    end else if (link.resume) begin
      next_seq  <= link.peer_exp;
      peer_live <= 0;
    end else begin
      if (flit_valid && flit_ready && peer_live) begin
        next_seq <= next_seq + 1'b1;
        data_tx  <= data_tx + 1;
      end
      // Data starts once a normal frame shows the receiver active
      if (link.active && sb_normal_valid) peer_live <= 1;
      if (!link.active) peer_live <= 0;
    end
  end

  // ===========================================================================
  // Event counts
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inits    <= 0;
      resumes  <= 0;
      ups      <= 0;
      retrains <= 0;
      timeouts <= 0;
    end else begin
      if (link.init) inits <= inits + 1;
      if (link.resume) resumes <= resumes + 1;
      if (link_up_evt) ups <= ups + 1;
      if (retrain_evt) retrains <= retrains + 1;
      if (timeout_evt) timeouts <= timeouts + 1;
      if (link.init && link.resume) $fatal(1, "tx end: init and resume together");
      if ((link.init || link.resume) && link.active) $fatal(1, "tx end: pulse while active");
      if (link_up_evt != (link.active && !$past(link.active)))
        $fatal(1, "tx end: link_up_evt without a rising active");
      if (link_down_evt != (!link.active && $past(link.active)))
        $fatal(1, "tx end: link_down_evt without a falling active");
    end
  end

endmodule
