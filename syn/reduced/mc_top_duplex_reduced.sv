// =============================================================================
// mc_top_duplex_reduced.sv : build A top at the reduced size
// =============================================================================

module mc_top_duplex_reduced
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

    // AXI4-Stream out
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [    BeatW-1:0] m_axis_tdata,
    output logic [BeatBytes-1:0] m_axis_tkeep,
    output logic                 m_axis_tlast,
    output logic [    ChanW-1:0] m_axis_tdest,
    output logic [          1:0] m_axis_tuser,
    input  logic [        N-1:0] rx_chan_ready,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready,

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,
    input logic                   phy_rx_ready,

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

  mc_top_duplex #(
      .CFG(CFG_REDUCED)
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
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .rx_chan_ready(rx_chan_ready),
      .phy_tx_data  (phy_tx_data),
      .phy_tx_valid (phy_tx_valid),
      .phy_tx_ready (phy_tx_ready),
      .phy_rx_data  (phy_rx_data),
      .phy_rx_valid (phy_rx_valid),
      .phy_rx_lock  (phy_rx_lock),
      .phy_rx_ready (phy_rx_ready),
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
