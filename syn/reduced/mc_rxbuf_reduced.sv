// =============================================================================
// mc_rxbuf_reduced.sv : receive cell buffer at the reduced configuration
// =============================================================================

module mc_rxbuf_reduced
  import mc_pkg::*;
#(
    localparam mc_cfg_t     CFG = CFG_REDUCED,
    localparam int unsigned N   = CFG.channels
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  mc_link_ctl_t                                    link,
    input  logic                                            acc_valid,
    input  mc_payload_t                                     acc_payload,
    output logic                                            room,
    input  logic         [        N-1:0][CFG.cred_bits-2:0] unused,
    output mc_rx_evt_t                                      evt,
    output logic                                            m_tvalid,
    input  logic                                            m_tready,
    output logic         [    BeatW-1:0]                    m_tdata,
    output logic         [BeatBytes-1:0]                    m_tkeep,
    output logic                                            m_tlast,
    output logic         [    ChanW-1:0]                    m_tdest,
    output logic         [          1:0]                    m_tuser,
    input  logic         [        N-1:0]                    rx_chan_ready,
    output logic                                            drop_evt,
    output logic                                            drop_second,
    output mc_chan_t                                        drop_chan,
    output logic                                            sweep_busy
);

  mc_rxbuf #(
      .CFG(CFG)
  ) u_rxbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .acc_valid    (acc_valid),
      .acc_payload  (acc_payload),
      .room         (room),
      .unused       (unused),
      .evt          (evt),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tdest      (m_tdest),
      .m_tuser      (m_tuser),
      .rx_chan_ready(rx_chan_ready),
      .drop_evt     (drop_evt),
      .drop_second  (drop_second),
      .drop_chan    (drop_chan),
      .sweep_busy   (sweep_busy)
  );

endmodule
