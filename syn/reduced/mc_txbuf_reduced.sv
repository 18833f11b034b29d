// =============================================================================
// mc_txbuf_reduced.sv : transmit staging buffer at the reduced configuration
// =============================================================================

module mc_txbuf_reduced
  import mc_pkg::*;
#(
    localparam mc_cfg_t     CFG = CFG_REDUCED,
    localparam int unsigned N   = CFG.channels
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  mc_link_ctl_t                   link,
    input  mc_ctrl_t                       ctrl,
    input  logic                           s_tvalid,
    output logic                           s_tready,
    input  logic           [    BeatW-1:0] s_tdata,
    input  logic           [BeatBytes-1:0] s_tkeep,
    input  logic                           s_tlast,
    input  logic           [    ChanW-1:0] s_tdest,
    input  logic           [          0:0] s_tuser,
    output logic           [        N-1:0] tx_chan_ready,
    output logic                           stage_valid,
    output mc_chan_t                       stage_chan,
    output logic                           stage_two,
    output logic           [        N-1:0] head_lat,
    output logic           [        N-1:0] head_two_ok,
    output logic                           byp_valid,
    output mc_bypass_req_t                 byp_req,
    input  logic                           byp_gnt,
    input  logic                           grant_valid,
    input  mc_grant_t                      grant,
    input  logic           [        N-1:0] grant_onehot,
    input  logic           [        N-1:0] credit_two,
    output mc_rec_pair_t                   rec_out,
    input  mc_tbl_req_t                    tbl_req,
    output logic           [         15:0] tbl_rdata,
    output logic                           tkeep_err
);

  mc_txbuf #(
      .CFG(CFG)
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
      .credit_two   (credit_two),
      .rec_out      (rec_out),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata),
      .tkeep_err    (tkeep_err)
  );

endmodule
