// =============================================================================
// mc_csr_reduced.sv : registers and statistics at the reduced configuration
// =============================================================================

module mc_csr_reduced
  import mc_pkg::*;
#(
    localparam mc_cfg_t CFG = CFG_REDUCED
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic          [11:0] paddr,
    input  logic          [ 2:0] pprot,
    input  logic          [31:0] pwdata,
    input  logic          [ 3:0] pstrb,
    output logic          [31:0] prdata,
    output logic                 pready,
    output logic                 pslverr,
    output logic                 irq,
    output mc_ctrl_t             ctrl,
    input  mc_status_t           status,
    input  mc_event_t            events,
    input  logic                 rec_drop_second,
    input  mc_seq_t              exp_seq,
    input  logic          [ 2:0] marker_lane,
    input  mc_stat_beat_t        tx_beat,
    input  mc_stat_beat_t        rx_beat,
    output mc_tbl_req_t          tbl_req,
    input  logic          [15:0] tbl_rdata_txbuf,
    input  logic          [15:0] tbl_rdata_sched,
    input  logic          [15:0] tbl_rdata_credgen
);

  mc_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pprot            (pprot),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .ctrl             (ctrl),
      .status           (status),
      .events           (events),
      .rec_drop_second  (rec_drop_second),
      .exp_seq          (exp_seq),
      .marker_lane      (marker_lane),
      .tx_beat          (tx_beat),
      .rx_beat          (rx_beat),
      .tbl_req          (tbl_req),
      .tbl_rdata_txbuf  (tbl_rdata_txbuf),
      .tbl_rdata_sched  (tbl_rdata_sched),
      .tbl_rdata_credgen(tbl_rdata_credgen)
  );

endmodule
