// =============================================================================
// mc_credgen_reduced.sv : receive credit generation at the reduced configuration
// =============================================================================

module mc_credgen_reduced
  import mc_pkg::*;
#(
    localparam mc_cfg_t     CFG = CFG_REDUCED,
    localparam int unsigned N   = CFG.channels
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  mc_link_ctl_t                            link,
    input  mc_ctrl_t                                ctrl,
    input  mc_rx_evt_t                              evt,
    output logic         [N-1:0][CFG.cred_bits-2:0] unused,
    input  logic                                    peer_nak,
    output mc_cred_upd_t [  1:0]                    hdr_cred,
    input  logic                                    hdr_cred_take,
    input  mc_tbl_req_t                             tbl_req,
    output logic         [ 15:0]                    tbl_rdata
);

  mc_credgen #(
      .CFG(CFG)
  ) u_credgen (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .evt          (evt),
      .unused       (unused),
      .peer_nak     (peer_nak),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata)
  );

endmodule
