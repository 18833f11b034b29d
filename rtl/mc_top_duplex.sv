// =============================================================================
// mc_top_duplex.sv : build A full-duplex link controller
// =============================================================================

module mc_top_duplex
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels
) (
    input  logic                 clk,
    input  logic                 rst_n,

    // AXI4-Stream in
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatW-1:0]     s_axis_tdata,
    input  logic [BeatBytes-1:0] s_axis_tkeep,
    input  logic                 s_axis_tlast,
    input  logic [ChanW-1:0]     s_axis_tdest,
    input  logic [0:0]           s_axis_tuser,
    output logic [N-1:0]         tx_chan_ready,

    // AXI4-Stream out
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [BeatW-1:0]     m_axis_tdata,
    output logic [BeatBytes-1:0] m_axis_tkeep,
    output logic                 m_axis_tlast,
    output logic [ChanW-1:0]     m_axis_tdest,
    output logic [1:0]           m_axis_tuser,
    input  logic [N-1:0]         rx_chan_ready,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // PHY receive
    input  logic [Lanes*LaneW-1:0] phy_rx_data,
    input  logic [Lanes-1:0]       phy_rx_valid,
    input  logic [Lanes-1:0]       phy_rx_lock,
    input  logic                   phy_rx_ready,

    // APB4
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [11:0]          paddr,
    input  logic [31:0]          pwdata,
    input  logic [3:0]           pstrb,
    input  logic [2:0]           pprot,
    output logic [31:0]          prdata,
    output logic                 pready,
    output logic                 pslverr,
    output logic                 irq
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

  mc_ctrl_t     ctrl;
  mc_link_ctl_t link;
  mc_status_t   status;
  mc_tbl_req_t  tbl_req;
  logic [15:0]  tbl_rdata_txbuf;
  logic [15:0]  tbl_rdata_sched;
  logic [15:0]  tbl_rdata_credgen;
  mc_event_t    events;
  logic [2:0]   marker_lane;

  // ===========================================================================
  // Receive-side nets
  // ===========================================================================

  logic               rx_flit_valid;
  mc_flit_t           rx_flit;
  mc_ret_t            ret;
  mc_seq_t            exp_seq;
  logic               nak_req;
  logic               nak_sent;
  logic               acc_valid;
  mc_payload_t        acc_payload;
  logic               rxbuf_room;
  mc_rx_evt_t         rx_evt;
  logic [N-1:0]       avail_ge1;
  logic [N-1:0]       avail_ge2;
  mc_cred_upd_t [1:0] hdr_cred;
  logic               hdr_cred_take;

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  logic           stage_valid;
  mc_chan_t       stage_chan;
  logic           stage_two;
  logic [N-1:0]   head_lat;
  logic [N-1:0]   head_two_ok;
  logic           byp_valid;
  mc_bypass_req_t byp_req;
  logic           byp_gnt;
  logic           grant_valid;
  mc_grant_t      grant;
  logic [N-1:0]   grant_onehot;
  mc_rec_pair_t   pack_rec;
  logic [1:0]     pack_lat_pop;
  logic [1:0]     pack_bulk_pop;
  logic [N-1:0]   pack_bulk_busy;
  logic           pay_valid;
  logic           pay_ready;
  mc_payload_t    pay_data;
  logic           txf_valid;
  logic           txf_ready;
  mc_txflit_t     txf;
  logic           tx_flit_valid;
  logic           tx_flit_ready;
  mc_flit_t       tx_flit;
  logic           retrain_req;

  mc_txbuf #(
      .CFG(CFG)
  ) u_txbuf (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .link         (link),
      .s_tvalid     (s_axis_tvalid),
      .s_tready     (s_axis_tready),
      .s_tdata      (s_axis_tdata),
      .s_tkeep      (s_axis_tkeep),
      .s_tlast      (s_axis_tlast),
      .s_tdest      (s_axis_tdest),
      .s_tuser      (s_axis_tuser),
      .tx_chan_ready(tx_chan_ready),
      .stage_valid  (stage_valid),
      .stage_chan   (stage_chan),
      .stage_two    (stage_two),
      .head_lat     (head_lat),
      .head_two_ok  (head_two_ok),
      .byp_valid    (byp_valid),
      .byp_req      (byp_req),
      .byp_gnt      (byp_gnt),
      .grant_valid  (grant_valid),
      .grant        (grant),
      .grant_onehot (grant_onehot),
      .rec_out      (pack_rec),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata_txbuf),
      .tkeep_err    (events.tkeep_err)
  );

  mc_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .stage_valid(stage_valid),
      .stage_chan (stage_chan),
      .stage_two  (stage_two),
      .head_lat   (head_lat),
      .head_two_ok(head_two_ok),
      .byp_valid  (byp_valid),
      .byp_req    (byp_req),
      .byp_gnt    (byp_gnt),
      .grant_valid(grant_valid),
      .grant       (grant),
      .grant_onehot(grant_onehot),
      .lat_pop    (pack_lat_pop),
      .bulk_pop   (pack_bulk_pop),
      .bulk_busy  (pack_bulk_busy),
      .ret        (ret),
      .tbl_req    (tbl_req),
      .tbl_rdata  (tbl_rdata_sched)
  );

  mc_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .link     (link),
      .rec_in   (pack_rec),
      .lat_pop  (pack_lat_pop),
      .bulk_pop (pack_bulk_pop),
      .bulk_busy(pack_bulk_busy),
      .pay_valid(pay_valid),
      .pay_ready(pay_ready),
      .pay_data (pay_data)
  );

  mc_replay #(
      .CFG(CFG)
  ) u_replay (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .link        (link),
      .ctrl        (ctrl),
      .pay_valid   (pay_valid),
      .pay_ready   (pay_ready),
      .pay_data    (pay_data),
      .ret         (ret),
      .txf_valid   (txf_valid),
      .txf_ready   (txf_ready),
      .txf         (txf),
      .retrain_req (retrain_req),
      .replay_evt  (events.replay),
      .limit_evt   (events.replay_limit)
  );

  mc_pack_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .link         (link),
      .txf_valid    (txf_valid),
      .txf_ready    (txf_ready),
      .txf          (txf),
      .exp_seq      (exp_seq),
      .nak_req      (nak_req),
      .nak_sent     (nak_sent),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .flit_valid   (tx_flit_valid),
      .flit_ready   (tx_flit_ready),
      .flit         (tx_flit),
      .flit_evt     (events.flit_tx),
      .data_evt     (events.data_tx),
      .nak_evt      (events.nak_tx)
  );

  // ===========================================================================
  // Lanes and training
  // ===========================================================================

  mc_link_phy #(
      .CFG(CFG)
  ) u_link_phy (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .ctrl          (ctrl),
      .flit_valid    (tx_flit_valid),
      .flit_ready    (tx_flit_ready),
      .flit          (tx_flit),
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
      .retrain_req   (retrain_req),
      .link          (link),
      .status        (status),
      .marker_err_evt(events.marker_err),
      .marker_err_lane(marker_lane),
      .retrain_evt   (events.retrain),
      .timeout_evt   (events.train_timeout),
      .link_up_evt   (events.link_up),
      .link_down_evt (events.link_down)
  );

  // ===========================================================================
  // Receive path
  // ===========================================================================

  mc_rxchk #(
      .CFG(CFG)
  ) u_rxchk (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .flit_valid (rx_flit_valid),
      .flit       (rx_flit),
      .room       (rxbuf_room),
      .acc_valid  (acc_valid),
      .acc_payload(acc_payload),
      .ret        (ret),
      .exp_seq    (exp_seq),
      .nak_req    (nak_req),
      .nak_sent   (nak_sent),
      .flit_evt   (events.flit_rx),
      .crc_evt    (events.crc_err),
      .seq_evt    (events.seq_err),
      .nak_evt    (events.nak_rx)
  );

  mc_rxbuf #(
      .CFG(CFG)
  ) u_rxbuf (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .link         (link),
      .acc_valid    (acc_valid),
      .acc_payload  (acc_payload),
      .room         (rxbuf_room),
      .avail_ge1    (avail_ge1),
      .avail_ge2    (avail_ge2),
      .evt          (rx_evt),
      .m_tvalid     (m_axis_tvalid),
      .m_tready     (m_axis_tready),
      .m_tdata      (m_axis_tdata),
      .m_tkeep      (m_axis_tkeep),
      .m_tlast      (m_axis_tlast),
      .m_tdest      (m_axis_tdest),
      .m_tuser      (m_axis_tuser),
      .rx_chan_ready(rx_chan_ready),
      .drop_evt     (events.rec_drop),
      .drop_chan    (events.rec_drop_chan)
  );

  mc_credgen #(
      .CFG(CFG)
  ) u_credgen (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .evt          (rx_evt),
      .avail_ge1    (avail_ge1),
      .avail_ge2    (avail_ge2),
      .peer_nak     (ret.valid && ret.nak),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata_credgen)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  mc_stat_beat_t tx_beat;
  mc_stat_beat_t rx_beat;

  assign events.data_rx = acc_valid;

  // Statistics taps at the AXI4-Stream ports
  assign tx_beat.valid = s_axis_tvalid && s_axis_tready;
  assign tx_beat.chan  = s_axis_tdest;
  assign tx_beat.keep  = s_axis_tkeep;
  assign tx_beat.last  = s_axis_tlast;
  assign tx_beat.aborted = 1'b0;

  assign rx_beat.valid = m_axis_tvalid && m_axis_tready;
  assign rx_beat.chan  = m_axis_tdest;
  assign rx_beat.keep  = m_axis_tkeep;
  assign rx_beat.last  = m_axis_tlast;
  assign rx_beat.aborted = m_axis_tuser[1];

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
      .exp_seq          (exp_seq),
      .marker_lane      (marker_lane),
      .tx_beat          (tx_beat),
      .rx_beat          (rx_beat),
      .tbl_req          (tbl_req),
      .tbl_rdata_txbuf  (tbl_rdata_txbuf),
      .tbl_rdata_sched  (tbl_rdata_sched),
      .tbl_rdata_credgen(tbl_rdata_credgen)
  );

endmodule
