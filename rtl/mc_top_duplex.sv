// =============================================================================
// mc_top_duplex.sv : build A full-duplex link controller
// =============================================================================

module mc_top_duplex
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Stream in
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [    BeatW-1:0] s_axis_tdata,
    input  logic [BeatBytes-1:0] s_axis_tkeep,
    input  logic                 s_axis_tlast,
    input  logic [    ChanW-1:0] s_axis_tdest,
    input  logic [          0:0] s_axis_tuser,
    output logic [        N-1:0] tx_chan_ready,

    // AXI4-Stream out
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [    BeatW-1:0] m_axis_tdata,
    output logic [BeatBytes-1:0] m_axis_tkeep,
    output logic                 m_axis_tlast,
    output logic [    ChanW-1:0] m_axis_tdest,
    output logic [          1:0] m_axis_tuser,
    input  logic [        N-1:0] rx_chan_ready,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic core_rst_n;

  mc_sync_reset u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  // ===========================================================================
  // Shared control
  // ===========================================================================

  mc_ctrl_t             ctrl;
  mc_link_ctl_t         link;
  mc_status_t           status;
  mc_tbl_req_t          tbl_req;
  logic          [15:0] tbl_rdata_txbuf;
  logic          [15:0] tbl_rdata_sched;
  logic          [15:0] tbl_rdata_credgen;
  mc_event_t            events;
  logic          [ 2:0] marker_lane;

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  mc_ret_t              ret;
  mc_seq_t              exp_seq;
  logic                 nak_req;
  logic                 nak_sent;
  mc_cred_upd_t  [ 1:0] hdr_cred;
  logic                 hdr_cred_take;
  logic                 tx_flit_valid;
  logic                 tx_flit_ready;
  mc_flit_t             tx_flit;
  logic                 retrain_req;
  mc_stat_beat_t        tx_beat;

  mc_tx_path #(
      .CFG(CFG)
  ) u_tx_path (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .link           (link),
      .ctrl           (ctrl),
      .s_tvalid       (s_axis_tvalid),
      .s_tready       (s_axis_tready),
      .s_tdata        (s_axis_tdata),
      .s_tkeep        (s_axis_tkeep),
      .s_tlast        (s_axis_tlast),
      .s_tdest        (s_axis_tdest),
      .s_tuser        (s_axis_tuser),
      .tx_chan_ready  (tx_chan_ready),
      .ret            (ret),
      .exp_seq        (exp_seq),
      .nak_req        (nak_req),
      .nak_sent       (nak_sent),
      .hdr_cred       (hdr_cred),
      .hdr_cred_take  (hdr_cred_take),
      .flit_valid     (tx_flit_valid),
      .flit_ready     (tx_flit_ready),
      .flit           (tx_flit),
      .retrain_req    (retrain_req),
      .tbl_req        (tbl_req),
      .tbl_rdata_txbuf(tbl_rdata_txbuf),
      .tbl_rdata_sched(tbl_rdata_sched),
      .stat_beat      (tx_beat),
      .tkeep_evt      (events.tkeep_err),
      .replay_evt     (events.replay),
      .limit_evt      (events.replay_limit),
      .flit_evt       (events.flit_tx),
      .data_evt       (events.data_tx),
      .nak_evt        (events.nak_tx)
  );

  // ===========================================================================
  // Lanes and training
  // ===========================================================================

  logic     rx_flit_valid;
  mc_flit_t rx_flit;
  logic     sweep_busy;

  mc_link_phy #(
      .CFG(CFG)
  ) u_link_phy (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ctrl           (ctrl),
      .flit_valid     (tx_flit_valid),
      .flit_ready     (tx_flit_ready),
      .flit           (tx_flit),
      .phy_tx_data    (phy_tx_data),
      .phy_tx_valid   (phy_tx_valid),
      .phy_tx_ready   (phy_tx_ready),
      .phy_rx_data    (phy_rx_data),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rx_lock    (phy_rx_lock),
      .phy_rx_ready   (phy_rx_ready),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit        (rx_flit),
      .exp_seq        (exp_seq),
      .retrain_req    (retrain_req),
      .init_hold      (sweep_busy),
      .link           (link),
      .status         (status),
      .marker_err_evt (events.marker_err),
      .marker_err_lane(marker_lane),
      .retrain_evt    (events.retrain),
      .timeout_evt    (events.train_timeout),
      .link_up_evt    (events.link_up),
      .link_down_evt  (events.link_down)
  );

  // ===========================================================================
  // Receive path
  // ===========================================================================

  mc_stat_beat_t rx_beat;
  logic          drop_second;

  mc_rx_path #(
      .CFG(CFG)
  ) u_rx_path (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .link             (link),
      .ctrl             (ctrl),
      .flit_valid       (rx_flit_valid),
      .flit             (rx_flit),
      .m_tvalid         (m_axis_tvalid),
      .m_tready         (m_axis_tready),
      .m_tdata          (m_axis_tdata),
      .m_tkeep          (m_axis_tkeep),
      .m_tlast          (m_axis_tlast),
      .m_tdest          (m_axis_tdest),
      .m_tuser          (m_axis_tuser),
      .rx_chan_ready    (rx_chan_ready),
      .ret              (ret),
      .exp_seq          (exp_seq),
      .nak_req          (nak_req),
      .nak_sent         (nak_sent),
      .hdr_cred         (hdr_cred),
      .hdr_cred_take    (hdr_cred_take),
      .tbl_req          (tbl_req),
      .tbl_rdata_credgen(tbl_rdata_credgen),
      .stat_beat        (rx_beat),
      .flit_evt         (events.flit_rx),
      .crc_evt          (events.crc_err),
      .seq_evt          (events.seq_err),
      .nak_evt          (events.nak_rx),
      .data_evt         (events.data_rx),
      .drop_evt         (events.rec_drop),
      .drop_second      (drop_second),
      .drop_chan        (events.rec_drop_chan),
      .sweep_busy       (sweep_busy)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  mc_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .ctrl             (ctrl),
      .status           (status),
      .events           (events),
      .rec_drop_second  (drop_second),
      .exp_seq          (exp_seq),
      .marker_lane      (marker_lane),
      .tx_beat          (tx_beat),
      .rx_beat          (rx_beat),
      .tbl_req          (tbl_req),
      .tbl_rdata_txbuf  (tbl_rdata_txbuf),
      .tbl_rdata_sched  (tbl_rdata_sched),
      .tbl_rdata_credgen(tbl_rdata_credgen)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The first edge of a reset is skipped, because a reset held low from time
  // zero clears the flops only at that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !core_rst_n ##1 !core_rst_n |-> !s_axis_tready && !m_axis_tvalid && !phy_tx_valid &&
      !pready && !irq);

endmodule
