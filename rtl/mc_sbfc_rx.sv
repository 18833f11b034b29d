// =============================================================================
// mc_sbfc_rx.sv : build B sideband deframer
// =============================================================================

module mc_sbfc_rx
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_B
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               sb_rx_clk,
    input  logic               sb_rx_rst_n,
    input  logic               sb_rx_sync,
    input  logic [SbWires-1:0] sb_rx_data,
    output mc_ret_t            ret,
    output logic               train_valid,
    output mc_sb_body_t        train_body,
    output logic               crc_err_evt
);

  assign ret         = '0;
  assign train_valid = 1'b0;
  assign train_body  = '0;
  assign crc_err_evt = 1'b0;

endmodule
