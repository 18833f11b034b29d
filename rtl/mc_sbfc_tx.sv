// =============================================================================
// mc_sbfc_tx.sv : build B sideband framer
// =============================================================================

module mc_sbfc_tx
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B
) (
    input  logic               clk,
    input  logic               rst_n,
    input  mc_link_ctl_t       link,
    input  mc_seq_t            exp_seq,
    input  logic               nak_req,
    output logic               nak_sent,
    input  mc_cred_upd_t [1:0] hdr_cred,
    output logic               hdr_cred_take,
    input  logic               train_en,
    input  mc_sb_body_t        train_body,
    input  logic               sb_clk,
    input  logic               sb_rst_n,
    output logic               sb_tx_clk,
    output logic               sb_tx_sync,
    output logic [SbWires-1:0] sb_tx_data
);

  assign nak_sent      = 1'b0;
  assign hdr_cred_take = 1'b0;
  assign sb_tx_clk     = sb_clk;
  assign sb_tx_sync    = 1'b0;
  assign sb_tx_data    = '0;

endmodule
