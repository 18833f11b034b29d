// =============================================================================
// mc_top_tx.sv : build B transmit-only link controller
// =============================================================================

module mc_top_tx
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B,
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

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // Sideband receive
    input logic               sb_rx_clk,
    input logic               sb_rx_rst_n,
    input logic               sb_rx_sync,
    input logic [SbWires-1:0] sb_rx_data,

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
  logic sb_rst_n;

  mc_sync_reset u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  mc_sync_reset u_sb_rst_sync (
      .clk      (sb_rx_clk),
      .rst_in_n (sb_rx_rst_n),
      .rst_out_n(sb_rst_n)
  );

  // ===========================================================================
  // Shared control
  // ===========================================================================

  mc_ctrl_t            ctrl;
  mc_link_ctl_t        link;
  mc_status_t          status;
  mc_tbl_req_t         tbl_req;
  logic         [15:0] tbl_rdata_txbuf;
  logic         [15:0] tbl_rdata_sched;
  mc_event_t           events;

  // ===========================================================================
  // Sideband return
  // ===========================================================================

  mc_ret_t             ret;
  logic                sb_train_valid;
  mc_sb_body_t         sb_train_body;
  logic                sb_crc_err;

  mc_sbfc_rx #(
      .CFG(CFG)
  ) u_sbfc_rx (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .sb_rx_clk  (sb_rx_clk),
      .sb_rx_rst_n(sb_rst_n),
      .sb_rx_sync (sb_rx_sync),
      .sb_rx_data (sb_rx_data),
      .ret        (ret),
      .train_valid(sb_train_valid),
      .train_body (sb_train_body),
      .crc_err_evt(sb_crc_err)
  );

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  logic          tx_flit_valid;
  logic          tx_flit_ready;
  mc_flit_t      tx_flit;
  logic          retrain_req;
  mc_stat_beat_t tx_beat;

  // This top receives no flits, so the header fill inputs are tied off and
  // the framer's NAK and credit handshakes stay idle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          nak_sent;
  logic          hdr_cred_take;
  logic          nak_evt;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .exp_seq        ('0),
      .nak_req        (1'b0),
      .nak_sent       (nak_sent),
      .hdr_cred       ('0),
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
      .nak_evt        (nak_evt)
  );

  // ===========================================================================
  // Lanes and training
  // ===========================================================================

  mc_link_phy_tx #(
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
      .sb_train_valid (sb_train_valid),
      .sb_train       (mc_sb_train_t'(sb_train_body)),
      .sb_normal_valid(ret.valid),
      .retrain_req    (retrain_req),
      .link           (link),
      .status         (status),
      .retrain_evt    (events.retrain),
      .timeout_evt    (events.train_timeout),
      .link_up_evt    (events.link_up),
      .link_down_evt  (events.link_down)
  );

  // ===========================================================================
  // Events of the missing receive half
  // ===========================================================================

  // Sideband frames dropped for a bad CRC or type count as crc_err here
  assign events.flit_rx       = 1'b0;
  assign events.crc_err       = sb_crc_err;
  assign events.seq_err       = 1'b0;
  assign events.nak_tx        = 1'b0;
  assign events.nak_rx        = ret.valid && ret.nak;
  assign events.rec_drop      = 1'b0;
  assign events.rec_drop_chan = '0;
  assign events.marker_err    = 1'b0;
  assign events.data_rx       = 1'b0;

  // ===========================================================================
  // Registers
  // ===========================================================================

  mc_csr #(
      .CFG (CFG),
      .HALF(HALF_TX)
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
      .rec_drop_second  (1'b0),
      .exp_seq          ('0),
      .marker_lane      ('0),
      .tx_beat          (tx_beat),
      .rx_beat          ('0),
      .tbl_req          (tbl_req),
      .tbl_rdata_txbuf  (tbl_rdata_txbuf),
      .tbl_rdata_sched  (tbl_rdata_sched),
      .tbl_rdata_credgen('0)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The first edge of a reset is skipped, because a reset held low from time
  // zero clears the flops only at that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !core_rst_n ##1 !core_rst_n |-> !s_axis_tready && !phy_tx_valid && !pready && !irq);

endmodule
