// =============================================================================
// mc_pack_framer.sv : link header fill and flit CRC-32
// =============================================================================

module mc_pack_framer
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type txflit_t = mc_txflit_t,
    parameter type flit_t = mc_flit_t
) (
    input  logic               clk,
    /* verilator lint_off SYNCASYNCNET */
    // Reset also disables the assertions
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the activity level and the initialization pulse matter here
    input  mc_link_ctl_t       link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               txf_valid,
    output logic               txf_ready,
    input  txflit_t            txf,
    input  mc_seq_t            exp_seq,
    input  logic               nak_req,
    output logic               nak_sent,
    input  mc_cred_upd_t [1:0] hdr_cred,
    output logic               hdr_cred_take,
    output logic               flit_valid,
    input  logic               flit_ready,
    output flit_t              flit,
    output logic               flit_evt,
    output logic               data_evt,
    output logic               nak_evt
);

  localparam int unsigned BodyBytes = HdrBytes + PayBytes;
  localparam int unsigned BodyW = BodyBytes * 8;
  localparam bit InBand = (CFG.sideband == 0);

  typedef logic [BodyW-1:0] body_t;

  // ===========================================================================
  // Handshake
  // ===========================================================================

  logic stage1_valid;
  logic stage2_valid;
  logic advance;
  logic commit;
  logic flush;

  // Both stages and the CRC move together, so a stall at the lanes holds
  // the whole pipeline.
  assign flush     = !link.active || link.init;
  assign advance   = !stage2_valid || flit_ready;
  assign txf_ready = link.active && !link.init && advance;
  assign commit    = txf_valid && txf_ready;

  // ===========================================================================
  // Header fill at commit
  // ===========================================================================

  mc_link_hdr_t header;
  body_t        body;

  always_comb begin
    header = '0;
    header.seq = txf.seq;
    header.ftype = txf.data ? (nak_req ? FT_DATA_NAK : FT_DATA) : (nak_req ? FT_IDLE_NAK : FT_IDLE);
    if (InBand) begin
      header.ack   = exp_seq;
      header.cred0 = hdr_cred[0];
      header.cred1 = hdr_cred[1];
    end
    body = {txf.payload, header};
  end

  assign nak_sent      = commit && nak_req;
  assign hdr_cred_take = commit && InBand;

  // ===========================================================================
  // Body registers
  // ===========================================================================

  body_t stage1_body;
  body_t stage2_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else if (flush) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else if (advance) begin
      stage1_valid <= commit;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage1_body <= body;
      stage2_body <= stage1_body;
    end
  end

  // ===========================================================================
  // CRC-32 over bytes 0 to 59
  // ===========================================================================

  logic [31:0] crc;

  mc_crc32 u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .data   (body),
      .crc    (crc)
  );

  // ===========================================================================
  // Output and events
  // ===========================================================================

  localparam int unsigned TypeW = $bits(mc_ftype_e);

  logic [TypeW-1:0] out_type;

  assign flit_valid = stage2_valid && link.active && !link.init;
  assign flit       = flit_t'({crc, stage2_body});
  assign out_type   = stage2_body[TypeW-1:0];
  assign flit_evt   = flit_valid && flit_ready;
  assign data_evt   = flit_evt && out_type[FtDataBit];
  assign nak_evt    = flit_evt && out_type[FtNakBit];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_flit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && !flit_ready |=> !link.active || link.init || (flit_valid && $stable(
      flit
  )));

  a_txf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      txf_valid && !txf_ready && link.active && !link.init |=> !link.active || link.init ||
      (txf_valid && $stable(
      txf
  )));

  a_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link.active |-> !flit_valid && !txf_ready && !nak_sent && !hdr_cred_take);

endmodule
