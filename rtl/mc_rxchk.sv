// =============================================================================
// mc_rxchk.sv : receive flit check, sequence and NAK state
// =============================================================================

module mc_rxchk
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type link_t = mc_link_ctl_t,
    parameter type ctrl_t = mc_ctrl_t,
    parameter type flit_t = mc_flit_t,
    parameter type ret_t = mc_ret_t
) (
    input  logic        clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the active level and the initialization pulse are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_t       link,
    // Only the NAK timer is used here
    input  ctrl_t       ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        flit_valid,
    input  flit_t       flit,
    input  logic        room,
    output logic        acc_valid,
    output mc_payload_t acc_payload,
    output ret_t        ret,
    output mc_seq_t     exp_seq,
    output logic        nak_req,
    input  logic        nak_sent,
    output logic        flit_evt,
    output logic        crc_evt,
    output logic        seq_evt,
    output logic        nak_evt
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned SeqMsb = SeqW - 1;

  // The header fixes the sequence width
  if (CFG.seq_bits != SeqW) begin : g_seq_width
    $error("mc_rxchk: CFG.seq_bits differs from the header sequence width");
  end

  typedef enum logic [1:0] {
    NAK_NONE = 2'd0,
    NAK_PEND = 2'd1,
    NAK_SENT = 2'd2
  } nak_state_e;

  // ===========================================================================
  // CRC stages
  // ===========================================================================

  logic     [31:0] crc;
  logic            s1_valid_q;
  logic            s2_valid_q;
  mc_flit_t        s1_flit_q;
  mc_flit_t        s2_flit_q;

  // The flit stream cannot stall, so the CRC advances every cycle
  mc_crc32 u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(1'b1),
      .data   (flit[CrcLo-1:0]),
      .crc    (crc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= flit_valid && !link.init;
      s2_valid_q <= s1_valid_q && !link.init;
    end
  end

  always_ff @(posedge clk) begin
    s1_flit_q <= flit;
    s2_flit_q <= s1_flit_q;
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  mc_link_hdr_t        hdr;
  logic                type_ok;
  logic                good;
  mc_seq_t             ahead;
  logic                in_order;
  logic                behind;
  logic                accept;
  logic                gap;
  logic                refuse;
  logic                raise;
  mc_seq_t             late_ahead;
  logic                late_pass;
  logic                late_gap;

  nak_state_e          nak_q;
  logic         [15:0] timer_q;
  mc_seq_t             exp_q;
  mc_seq_t             late_q;
  logic                expire;

  always_comb begin
    hdr = mc_link_hdr_t'(s2_flit_q[HdrBytes*8-1:0]);
    unique case (hdr.ftype)
      FT_IDLE, FT_DATA, FT_IDLE_NAK, FT_DATA_NAK: type_ok = 1'b1;
      default: type_ok = 1'b0;
    endcase
    good       = s2_valid_q && type_ok && (crc == s2_flit_q[FlitW-1:CrcLo]);

    // Distance (S - E) mod 1024, half the space or more is behind
    ahead      = hdr.seq - exp_q;
    in_order   = ahead == '0;
    behind     = ahead[SeqMsb];

    accept     = good && hdr.ftype[FtDataBit] && in_order && room && link.active;
    refuse     = good && hdr.ftype[FtDataBit] && in_order && !room && link.active;
    gap        = good && !in_order && !behind && link.active;
    raise      = (s2_valid_q && !good) || refuse || gap;
    expire     = (nak_q == NAK_SENT) && (timer_q == 16'd1);

    // Flits decided after active falls are never accepted. Their distance is
    // taken from late_q, which counts on from E over the in-order data flits
    // dropped, because against the frozen E the second of two in-order flits
    // would look like a gap.
    late_ahead = hdr.seq - late_q;
    late_pass  = good && hdr.ftype[FtDataBit] && (late_ahead == '0) && !link.active;
    late_gap   = good && (late_ahead != '0) && !late_ahead[SeqMsb] && !link.active;
  end

  // ===========================================================================
  // Expected sequence and NAK state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_q   <= '0;
      nak_q   <= NAK_NONE;
      timer_q <= '0;
    end else if (link.init) begin
      exp_q   <= '0;
      nak_q   <= NAK_NONE;
      timer_q <= '0;
    end else if (!link.active) begin
      // A retrain resends from E at resume, so a held NAK is dropped
      nak_q   <= NAK_NONE;
      timer_q <= '0;
    end else begin
      if (accept) exp_q <= exp_q + 1'b1;

      unique case (nak_q)
        NAK_NONE: if (raise) nak_q <= NAK_PEND;
        NAK_PEND:
        if (nak_sent) begin
          nak_q   <= accept ? NAK_NONE : NAK_SENT;
          timer_q <= ctrl.nak_timer;
        end
        NAK_SENT: begin
          if (timer_q != '0) timer_q <= timer_q - 1'b1;
          // A repeat may be raised in the cycle the timer runs out
          if (accept) nak_q <= NAK_NONE;
          else if (expire) nak_q <= raise ? NAK_PEND : NAK_NONE;
        end
        default:  nak_q <= NAK_NONE;
      endcase
    end
  end

  // Sequence after active falls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (link.init) begin
      late_q <= '0;
    end else if (link.active) begin
      late_q <= accept ? exp_q + 1'b1 : exp_q;
    end else if (late_pass) begin
      late_q <= late_q + 1'b1;
    end
  end

  assign nak_req = nak_q == NAK_PEND;
  assign exp_seq = exp_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
      ret       <= '0;
      flit_evt  <= 1'b0;
      crc_evt   <= 1'b0;
      seq_evt   <= 1'b0;
      nak_evt   <= 1'b0;
    end else begin
      acc_valid      <= accept && !link.init;
      ret.valid      <= good && !link.init;
      ret.nak        <= hdr.ftype[FtNakBit];
      ret.ack        <= hdr.ack;
      ret.cred_valid <= 2'b11;
      ret.cred       <= {hdr.cred1, hdr.cred0};
      flit_evt       <= s2_valid_q && !link.init;
      crc_evt        <= s2_valid_q && !good && !link.init;
      seq_evt        <= (gap || late_gap) && !link.init;
      nak_evt        <= good && hdr.ftype[FtNakBit] && !link.init;
    end
  end

  always_ff @(posedge clk) begin
    acc_payload <= s2_flit_q[CrcLo-1:HdrBytes*8];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_req_until_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    nak_req && !nak_sent && link.active && !link.init |=> nak_req);

  a_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> room);

  a_accept_active :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> $past(link.active));

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {accept, refuse, gap, late_pass, late_gap}
  ));

  a_late_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !link.active |=> !nak_req);

  a_late_from_exp :
  assert property (@(posedge clk) disable iff (!rst_n)
    link.active && !link.init |=> late_q == exp_q);

endmodule
