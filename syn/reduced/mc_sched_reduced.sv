// =============================================================================
// mc_sched_reduced.sv : record scheduler at the reduced configuration
// =============================================================================

module mc_sched_reduced
  import mc_pkg::*;
#(
    localparam mc_cfg_t     CFG = CFG_REDUCED,
    localparam int unsigned N   = CFG.channels
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  mc_link_ctl_t           link,
    input  mc_ctrl_t               ctrl,
    input  logic                   stage_valid,
    input  mc_chan_t               stage_chan,
    input  logic                   stage_two,
    input  logic           [N-1:0] head_lat,
    input  logic           [N-1:0] head_two_ok,
    input  logic                   byp_valid,
    input  mc_bypass_req_t         byp_req,
    output logic                   byp_gnt,
    output logic                   grant_valid,
    output mc_grant_t              grant,
    output logic           [N-1:0] grant_onehot,
    input  logic           [  1:0] lat_pop,
    input  logic           [  1:0] bulk_pop,
    input  logic           [N-1:0] bulk_busy,
    input  mc_ret_t                ret,
    input  mc_tbl_req_t            tbl_req,
    output logic           [ 15:0] tbl_rdata
);

  mc_sched #(
      .CFG(CFG)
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
      .lat_pop     (lat_pop),
      .bulk_pop    (bulk_pop),
      .bulk_busy   (bulk_busy),
      .ret         (ret),
      .tbl_req     (tbl_req),
      .tbl_rdata   (tbl_rdata)
  );

endmodule
