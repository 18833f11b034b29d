// =============================================================================
// mc_top_rx.sv : build B receive-only link controller
// =============================================================================

module mc_top_rx
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B,
    localparam int unsigned N = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Stream out
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [    BeatW-1:0] m_axis_tdata,
    output logic [BeatBytes-1:0] m_axis_tkeep,
    output logic                 m_axis_tlast,
    output logic [    ChanW-1:0] m_axis_tdest,
    output logic [          1:0] m_axis_tuser,
    input  logic [        N-1:0] rx_chan_ready,

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

    // Sideband transmit
    input  logic               sb_clk,
    input  logic               sb_rst_n,
    output logic               sb_tx_clk,
    output logic               sb_tx_sync,
    output logic [SbWires-1:0] sb_tx_data,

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
  // Resets
  // ===========================================================================

  logic core_rst_n;
  logic sb_core_rst_n;

  mc_sync_reset u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  mc_sync_reset u_sb_rst_sync (
      .clk      (sb_clk),
      .rst_in_n (sb_rst_n),
      .rst_out_n(sb_core_rst_n)
  );

  // ===========================================================================
  // Shared control
  // ===========================================================================

  mc_ctrl_t            ctrl;
  mc_link_ctl_t        link;
  mc_status_t          status;
  mc_tbl_req_t         tbl_req;
  logic         [15:0] tbl_rdata_credgen;
  mc_event_t           events;
  logic         [ 2:0] marker_lane;

  // ===========================================================================
  // Lanes and training
  // ===========================================================================

  logic                rx_flit_valid;
  mc_flit_t            rx_flit;
  mc_seq_t             exp_seq;
  logic                sb_train_en;
  mc_sb_train_t        sb_train;
  logic                sweep_busy;

  mc_link_phy_rx #(
      .CFG(CFG)
  ) u_link_phy (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ctrl           (ctrl),
      .phy_rx_data    (phy_rx_data),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rx_lock    (phy_rx_lock),
      .phy_rx_ready   (phy_rx_ready),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit        (rx_flit),
      .sb_train_en    (sb_train_en),
      .sb_train       (sb_train),
      .exp_seq        (exp_seq),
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

  logic                nak_req;
  logic                nak_sent;
  mc_cred_upd_t  [1:0] hdr_cred;
  logic                hdr_cred_take;
  mc_stat_beat_t       rx_beat;
  logic                drop_second;

  // Forward headers carry no acknowledge or credit in build B, so the
  // return extracted by the checker is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  mc_ret_t             ret_unused;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .ret              (ret_unused),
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
  // Sideband framer
  // ===========================================================================

  mc_sbfc_tx #(
      .CFG(CFG)
  ) u_sbfc_tx (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .link         (link),
      .exp_seq      (exp_seq),
      .nak_req      (nak_req),
      .nak_sent     (nak_sent),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .train_en     (sb_train_en),
      .train_body   (mc_sb_body_t'(sb_train)),
      .sb_clk       (sb_clk),
      .sb_rst_n     (sb_core_rst_n),
      .sb_tx_clk    (sb_tx_clk),
      .sb_tx_sync   (sb_tx_sync),
      .sb_tx_data   (sb_tx_data)
  );

  // ===========================================================================
  // Events of the missing transmit half
  // ===========================================================================

  // A NAK leaves in exactly one sideband frame, counted as nak_tx here
  assign events.flit_tx      = 1'b0;
  assign events.data_tx      = 1'b0;
  assign events.nak_tx       = nak_sent;
  assign events.replay       = 1'b0;
  assign events.replay_limit = 1'b0;
  assign events.tkeep_err    = 1'b0;

  // ===========================================================================
  // Registers
  // ===========================================================================

  mc_csr #(
      .CFG (CFG),
      .HALF(HALF_RX)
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
      .tx_beat          ('0),
      .rx_beat          (rx_beat),
      .tbl_req          (tbl_req),
      .tbl_rdata_txbuf  ('0),
      .tbl_rdata_sched  ('0),
      .tbl_rdata_credgen(tbl_rdata_credgen)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The first edge of a reset is skipped, because a reset held low from time
  // zero clears the flops only at that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !core_rst_n ##1 !core_rst_n |-> !m_axis_tvalid && !pready && !irq);

endmodule
