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

  logic                   stage_valid;
  mc_chan_t               stage_chan;
  logic                   stage_two;
  logic           [N-1:0] head_lat;
  logic           [N-1:0] head_two_ok;
  logic                   byp_valid;
  mc_bypass_req_t         byp_req;
  logic                   byp_gnt;
  logic                   grant_valid;
  mc_grant_t              grant;
  logic           [N-1:0] grant_onehot;
  mc_rec_pair_t           pack_rec;
  logic           [  1:0] pack_lat_pop;
  logic           [  1:0] pack_bulk_pop;
  logic           [N-1:0] pack_bulk_busy;
  logic                   pay_valid;
  logic                   pay_ready;
  mc_payload_t            pay_data;
  logic                   txf_valid;
  logic                   txf_ready;
  mc_txflit_t             txf;
  logic                   tx_flit_valid;
  logic                   tx_flit_ready;
  mc_flit_t               tx_flit;
  logic                   retrain_req;

  // The framer's receive inputs are idle here, because this top receives
  // no flits and its headers carry zero in the acknowledge and credit fields.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   nak_sent;
  logic                   hdr_cred_take;
  logic                   nak_evt;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .clk        (clk),
      .rst_n      (core_rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .pay_valid  (pay_valid),
      .pay_ready  (pay_ready),
      .pay_data   (pay_data),
      .ret        (ret),
      .txf_valid  (txf_valid),
      .txf_ready  (txf_ready),
      .txf        (txf),
      .retrain_req(retrain_req),
      .replay_evt (events.replay),
      .limit_evt  (events.replay_limit)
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
      .exp_seq      ('0),
      .nak_req      (1'b0),
      .nak_sent     (nak_sent),
      .hdr_cred     ('0),
      .hdr_cred_take(hdr_cred_take),
      .flit_valid   (tx_flit_valid),
      .flit_ready   (tx_flit_ready),
      .flit         (tx_flit),
      .flit_evt     (events.flit_tx),
      .data_evt     (events.data_tx),
      .nak_evt      (nak_evt)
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
  assign events.flit_rx    = 1'b0;
  assign events.crc_err    = sb_crc_err;
  assign events.seq_err    = 1'b0;
  assign events.nak_tx     = 1'b0;
  assign events.nak_rx     = ret.valid && ret.nak;
  assign events.rec_drop   = 1'b0;
  assign events.rec_drop_chan = '0;
  assign events.marker_err = 1'b0;
  assign events.data_rx    = 1'b0;

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Statistics tap at the AXI4-Stream input
  mc_stat_beat_t tx_beat;

  assign tx_beat.valid   = s_axis_tvalid && s_axis_tready;
  assign tx_beat.chan    = s_axis_tdest;
  assign tx_beat.keep    = s_axis_tkeep;
  assign tx_beat.last    = s_axis_tlast;
  assign tx_beat.aborted = 1'b0;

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
