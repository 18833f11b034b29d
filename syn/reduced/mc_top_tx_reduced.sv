// =============================================================================
// mc_top_tx_reduced.sv : build B transmit top at the reduced size
// =============================================================================

module mc_top_tx_reduced
  import mc_pkg::*;
#(
    localparam int unsigned N = CFG_REDUCED.channels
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

  // CFG_REDUCED is a build A setting, so build B keeps its own sideband and
  // replay depth and takes only the reduced channel count
  function automatic mc_cfg_t reduced_cfg();
    mc_cfg_t cfg = CFG_B;
    cfg.channels = CFG_REDUCED.channels;
    return cfg;
  endfunction

  localparam mc_cfg_t Cfg = reduced_cfg();

  mc_top_tx #(
      .CFG(Cfg)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .s_axis_tuser (s_axis_tuser),
      .tx_chan_ready(tx_chan_ready),
      .phy_tx_data  (phy_tx_data),
      .phy_tx_valid (phy_tx_valid),
      .phy_tx_ready (phy_tx_ready),
      .sb_rx_clk    (sb_rx_clk),
      .sb_rx_rst_n  (sb_rx_rst_n),
      .sb_rx_sync   (sb_rx_sync),
      .sb_rx_data   (sb_rx_data),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

endmodule
