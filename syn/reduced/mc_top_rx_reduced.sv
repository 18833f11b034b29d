// =============================================================================
// mc_top_rx_reduced.sv : build B receive top at the reduced size
// =============================================================================

module mc_top_rx_reduced
  import mc_pkg::*;
#(
    localparam int unsigned N = CFG_REDUCED.channels
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Stream out
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [    BeatW-1:0] m_axis_tdata,
    output logic [BeatBytes-1:0] m_axis_tkeep,
    output logic                 m_axis_tlast,
    output logic [    ChanW-1:0] m_axis_tdest,
    output logic [          1:0] m_axis_tuser,
    input  logic [        N-1:0] rx_chan_ready,

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

    // Sideband transmit
    input  logic               sb_clk,
    input  logic               sb_rst_n,
    output logic               sb_tx_clk,
    output logic               sb_tx_sync,
    output logic [SbWires-1:0] sb_tx_data,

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

  mc_top_rx #(
      .CFG(Cfg)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .rx_chan_ready(rx_chan_ready),
      .phy_rx_data  (phy_rx_data),
      .phy_rx_valid (phy_rx_valid),
      .phy_rx_lock  (phy_rx_lock),
      .phy_rx_ready (phy_rx_ready),
      .sb_clk       (sb_clk),
      .sb_rst_n     (sb_rst_n),
      .sb_tx_clk    (sb_tx_clk),
      .sb_tx_sync   (sb_tx_sync),
      .sb_tx_data   (sb_tx_data),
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
