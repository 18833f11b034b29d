// =============================================================================
// mc_tx_path.sv : transmit path from staging buffer to framer
// =============================================================================

module mc_tx_path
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
    input  logic                         s_tvalid,
    output logic                         s_tready,
    input  logic         [    BeatW-1:0] s_tdata,
    input  logic         [BeatBytes-1:0] s_tkeep,
    input  logic                         s_tlast,
    input  logic         [    ChanW-1:0] s_tdest,
    input  logic         [          0:0] s_tuser,
    output logic         [        N-1:0] tx_chan_ready,
    input  ret_t                         ret,
    input  mc_seq_t                      exp_seq,
    input  logic                         nak_req,
    output logic                         nak_sent,
    input  mc_cred_upd_t [          1:0] hdr_cred,
    output logic                         hdr_cred_take,
    output logic                         flit_valid,
    input  logic                         flit_ready,
    output flit_t                        flit,
    output logic                         retrain_req,
    input  tbl_req_t                     tbl_req,
    output logic         [         15:0] tbl_rdata_txbuf,
    output logic         [         15:0] tbl_rdata_sched,
    output beat_t                        stat_beat,
    output logic                         tkeep_evt,
    output logic                         replay_evt,
    output logic                         limit_evt,
    output logic                         flit_evt,
    output logic                         data_evt,
    output logic                         nak_evt
);

  // ===========================================================================
  // Staging and scheduling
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
  logic           [N-1:0] credit_two;

  mc_txbuf #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t)
  ) u_txbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .s_tdata      (s_tdata),
      .s_tkeep      (s_tkeep),
      .s_tlast      (s_tlast),
      .s_tdest      (s_tdest),
      .s_tuser      (s_tuser),
      .tx_chan_ready(tx_chan_ready),
      .credit_two   (credit_two),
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
      .tkeep_err    (tkeep_evt)
  );

  mc_sched #(
      .CFG      (CFG),
      .ret_t    (ret_t),
      .tbl_req_t(tbl_req_t)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .link        (link),
      .ctrl        (ctrl),
      .stage_valid (stage_valid),
      .stage_chan  (stage_chan),
      .stage_two   (stage_two),
      .head_lat    (head_lat),
      .head_two_ok (head_two_ok),
      .byp_valid   (byp_valid),
      .byp_req     (byp_req),
      .byp_gnt     (byp_gnt),
      .grant_valid (grant_valid),
      .grant       (grant),
      .grant_onehot(grant_onehot),
      .lat_pop     (pack_lat_pop),
      .bulk_pop    (pack_bulk_pop),
      .bulk_busy   (pack_bulk_busy),
      .ret         (ret),
      .credit_two  (credit_two),
      .tbl_req     (tbl_req),
      .tbl_rdata   (tbl_rdata_sched)
  );

  // ===========================================================================
  // Packing and replay
  // ===========================================================================

  logic        pay_valid;
  logic        pay_ready;
  mc_payload_t pay_data;
  logic        txf_valid;
  logic        txf_ready;
  mc_txflit_t  txf;

  mc_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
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
      .CFG  (CFG),
      .ret_t(ret_t)
  ) u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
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
      .replay_evt (replay_evt),
      .limit_evt  (limit_evt)
  );

  // ===========================================================================
  // Header fill and CRC
  // ===========================================================================

  // With CFG.sideband set the framer leaves the acknowledge and credit
  // fields at zero, and the return travels on the sideband instead.
  mc_pack_framer #(
      .CFG   (CFG),
      .flit_t(flit_t)
  ) u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .txf_valid    (txf_valid),
      .txf_ready    (txf_ready),
      .txf          (txf),
      .exp_seq      (exp_seq),
      .nak_req      (nak_req),
      .nak_sent     (nak_sent),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .flit_valid   (flit_valid),
      .flit_ready   (flit_ready),
      .flit         (flit),
      .flit_evt     (flit_evt),
      .data_evt     (data_evt),
      .nak_evt      (nak_evt)
  );

  // ===========================================================================
  // Statistics tap
  // ===========================================================================

  assign stat_beat.valid   = s_tvalid && s_tready;
  assign stat_beat.chan    = s_tdest;
  assign stat_beat.keep    = s_tkeep;
  assign stat_beat.last    = s_tlast;
  assign stat_beat.aborted = 1'b0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The first edge of a reset is skipped, because a reset held low from time
  // zero clears the flops only at that edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_tready && !flit_valid && !retrain_req);

endmodule
