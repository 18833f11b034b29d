// =============================================================================
// mc_txcred_reduced.sv : transmit credits at the reduced configuration
// =============================================================================

module mc_txcred_reduced
  import mc_pkg::*;
#(
    localparam mc_cfg_t     CFG = CFG_REDUCED,
    localparam int unsigned N   = CFG.channels
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  mc_link_ctl_t         link,
    input  mc_ctrl_t             ctrl,
    input  mc_ret_t              ret,
    input  logic         [N-1:0] take_one,
    input  logic         [N-1:0] take_two,
    input  logic         [N-1:0] busy,
    input  logic                 rel_issue,
    output logic         [N-1:0] ge1,
    output logic         [N-1:0] ge2,
    output logic                 rel_valid,
    output mc_chan_t             rel_chan,
    output logic         [N-1:0] rel_onehot,
    output logic         [  4:0] rel_m1
);

  mc_txcred #(
      .CFG(CFG)
  ) u_txcred (
      .clk       (clk),
      .rst_n     (rst_n),
      .link      (link),
      .ctrl      (ctrl),
      .ret       (ret),
      .take_one  (take_one),
      .take_two  (take_two),
      .busy      (busy),
      .rel_issue (rel_issue),
      .ge1       (ge1),
      .ge2       (ge2),
      .rel_valid (rel_valid),
      .rel_chan  (rel_chan),
      .rel_onehot(rel_onehot),
      .rel_m1    (rel_m1)
  );

endmodule
