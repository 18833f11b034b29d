// =============================================================================
// mc_rx_path.sv : receive path from flit check to credit generator
// =============================================================================

module mc_rx_path
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type ret_t = mc_ret_t,
    parameter type flit_t = mc_flit_t,
    parameter type tbl_req_t = mc_tbl_req_t,
    parameter type beat_t = mc_stat_beat_t,
    localparam int unsigned N = CFG.channels
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  mc_link_ctl_t                 link,
    input  mc_ctrl_t                     ctrl,
    input  logic                         flit_valid,
    input  flit_t                        flit,
    output logic                         m_tvalid,
    input  logic                         m_tready,
    output logic         [    BeatW-1:0] m_tdata,
    output logic         [BeatBytes-1:0] m_tkeep,
    output logic                         m_tlast,
    output logic         [    ChanW-1:0] m_tdest,
    output logic         [          1:0] m_tuser,
    input  logic         [        N-1:0] rx_chan_ready,
    output ret_t                         ret,
    output mc_seq_t                      exp_seq,
    output logic                         nak_req,
    input  logic                         nak_sent,
    output mc_cred_upd_t [          1:0] hdr_cred,
    input  logic                         hdr_cred_take,
    input  tbl_req_t                     tbl_req,
    output logic         [         15:0] tbl_rdata_credgen,
    output beat_t                        stat_beat,
    output logic                         flit_evt,
    output logic                         crc_evt,
    output logic                         seq_evt,
    output logic                         nak_evt,
    output logic                         data_evt,
    output logic                         drop_evt,
    output logic                         drop_second,
    output mc_chan_t                     drop_chan,
    output logic                         sweep_busy
);

  localparam bit InBand = (CFG.sideband == 0);

  // ===========================================================================
  // Flit check
  // ===========================================================================

  logic        acc_valid;
  mc_payload_t acc_payload;
  logic        rxbuf_room;

  mc_rxchk #(
      .CFG   (CFG),
      .flit_t(flit_t),
      .ret_t (ret_t)
  ) u_rxchk (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .flit_valid (flit_valid),
      .flit       (flit),
      .room       (rxbuf_room),
      .acc_valid  (acc_valid),
      .acc_payload(acc_payload),
      .ret        (ret),
      .exp_seq    (exp_seq),
      .nak_req    (nak_req),
      .nak_sent   (nak_sent),
      .flit_evt   (flit_evt),
      .crc_evt    (crc_evt),
      .seq_evt    (seq_evt),
      .nak_evt    (nak_evt)
  );

  assign data_evt = acc_valid;

  // ===========================================================================
  // Receive buffer
  // ===========================================================================

  mc_rx_evt_t                            rx_evt;
  logic       [N-1:0][CFG.cred_bits-2:0] unused;

  mc_rxbuf #(
      .CFG(CFG)
  ) u_rxbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .acc_valid    (acc_valid),
      .acc_payload  (acc_payload),
      .room         (rxbuf_room),
      .unused       (unused),
      .evt          (rx_evt),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tdest      (m_tdest),
      .m_tuser      (m_tuser),
      .rx_chan_ready(rx_chan_ready),
      .drop_evt     (drop_evt),
      .drop_second  (drop_second),
      .drop_chan    (drop_chan),
      .sweep_busy   (sweep_busy)
  );

  // ===========================================================================
  // Credit generation
  // ===========================================================================

  // A peer NAK speeds up the calendar sweep only in build A. The sideband
  // peer cannot report a lost frame, so lost updates wait for their regular
  // calendar slots there.
  logic peer_nak;

  assign peer_nak = InBand && ret.valid && ret.nak;

  mc_credgen #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t)
  ) u_credgen (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .evt          (rx_evt),
      .unused       (unused),
      .peer_nak     (peer_nak),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata_credgen)
  );

  // ===========================================================================
  // Statistics tap
  // ===========================================================================

  assign stat_beat.valid   = m_tvalid && m_tready;
  assign stat_beat.chan    = m_tdest;
  assign stat_beat.keep    = m_tkeep;
  assign stat_beat.last    = m_tlast;
  assign stat_beat.aborted = m_tuser[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The first edge of a reset is skipped, because a reset held low from time
  // zero clears the flops only at that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_tvalid && !acc_valid && !nak_req);

endmodule
