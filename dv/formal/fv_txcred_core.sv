// =============================================================================
// fv_txcred_core.sv : mc_txcred at CFG_FORMAL with its counters exposed
// =============================================================================

module fv_txcred_core
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_FORMAL,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned CB = CFG.cred_bits
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  mc_link_ctl_t                 link,
    input  mc_ctrl_t                     ctrl,
    input  mc_ret_t                      ret,
    input  logic         [N-1:0]         take_one,
    input  logic         [N-1:0]         take_two,
    input  logic         [N-1:0]         busy,
    input  logic                         rel_issue,
    output logic         [N-1:0]         ge1,
    output logic         [N-1:0]         ge2,
    output logic                         rel_valid,
    output mc_chan_t                     rel_chan,
    output logic         [N-1:0]         rel_onehot,
    output logic         [  4:0]         rel_m1,
    output logic         [N-1:0][CB-1:0] limit,
    output logic         [N-1:0][CB-1:0] used,
    output logic         [N-1:0][CB-1:0] avail,
    output logic         [N-1:0][CB-1:0] pending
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

  // Counter taps
  always_comb begin
    for (int c = 0; c < N; c++) begin
      limit[c]   = u_txcred.limit_q[c];
      used[c]    = u_txcred.used_now[c];
      avail[c]   = u_txcred.avail_q[c];
      pending[c] = u_txcred.incr[c];
    end
  end

endmodule
