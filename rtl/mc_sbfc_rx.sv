// =============================================================================
// mc_sbfc_rx.sv : build B sideband deframer
// =============================================================================

module mc_sbfc_rx
  import mc_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Widths come from the package, the same for every build
    parameter mc_cfg_t CFG = CFG_B
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                      clk,
    /* verilator lint_off SYNCASYNCNET */
    // Also feeds the crossing reset synchronizers and disables assertions
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      sb_rx_clk,
    input  logic                      sb_rx_rst_n,
    input  logic                      sb_rx_sync,
    input  logic        [SbWires-1:0] sb_rx_data,
    output mc_ret_t                   ret,
    output logic                      train_valid,
    output mc_sb_body_t               train_body,
    output logic                      crc_err_evt
);

  localparam int unsigned SyncStages = 2;
  localparam int unsigned FrameFifoDepth = 4;
  localparam int unsigned FrameBeats = SbFrameW / (2 * SbWires);
  localparam int unsigned FrameBeatW = $clog2(FrameBeats);
  localparam int unsigned BeatBits = 2 * SbWires;

  typedef struct packed {
    logic        bad;
    mc_sb_type_e ftype;
    mc_sb_body_t body;
  } entry_t;

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic core_cross_sync_n;
  /* verilator lint_off SYNCASYNCNET */
  // Also disables the assertions of the core half
  logic core_cross_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic sb_cross_rst_n;
  logic sb_local_rst_n;

  mc_sync_reset #(
      .STAGES(SyncStages)
  ) u_sb_local_rst (
      .clk      (sb_rx_clk),
      .rst_in_n (sb_rx_rst_n),
      .rst_out_n(sb_local_rst_n)
  );

  // Core half of the frame FIFO. A sideband reset enters through a
  // synchronizer, so the read side is cleared at a clk edge and never in the
  // middle of a pop. The AND with rst_n only matters in simulation, where
  // the chain starts at random.
  mc_sync_bit #(
      .STAGES   (SyncStages),
      .RESET_VAL(1'b0)
  ) u_core_cross_rst (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sb_rx_rst_n),
      .q    (core_cross_sync_n)
  );

  assign core_cross_rst_n = core_cross_sync_n && rst_n;

  // Sideband half, cleared only after the core half. Clearing the write
  // pointer first would let the read side see a torn pointer and pop stale
  // entries.
  mc_sync_reset #(
      .STAGES(SyncStages)
  ) u_sb_cross_rst (
      .clk      (sb_rx_clk),
      .rst_in_n (core_cross_rst_n),
      .rst_out_n(sb_cross_rst_n)
  );

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic [   SbWires:0] pins_rise;
  /* verilator lint_off UNUSEDSIGNAL */
  // The falling sample of sync is not used
  logic [   SbWires:0] pins_fall;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                sync_in;
  logic [BeatBits-1:0] beat_bits;

  mc_ddr_in #(
      .WIDTH(SbWires + 1)
  ) u_data_in (
      .clk   (sb_rx_clk),
      .rst_n (sb_local_rst_n),
      .d     ({sb_rx_sync, sb_rx_data}),
      .q_rise(pins_rise),
      .q_fall(pins_fall)
  );

  assign sync_in   = pins_rise[SbWires];
  assign beat_bits = {pins_fall[SbWires-1:0], pins_rise[SbWires-1:0]};

  // ===========================================================================
  // Frame assembly
  // ===========================================================================

  logic                                 locked;
  logic         [       FrameBeatW-1:0] count;
  logic         [SbFrameW-BeatBits-1:0] shift;
  logic                                 last_beat;
  logic                                 pending_q;
  logic                                 done_q;
  logic                                 drop_q;
  mc_sb_frame_t                         frame_q;

  assign last_beat = locked && !sync_in && (count == FrameBeatW'(FrameBeats - 1));

  // A complete frame is kept only if the next sync follows it directly.
  // Otherwise it may be the head of a frame cut by a transmitter reset and
  // padded with idle beats, whose CRC can pass by chance.
  always_ff @(posedge sb_rx_clk or negedge sb_local_rst_n) begin
    if (!sb_local_rst_n) begin
      locked    <= 1'b0;
      count     <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= last_beat;
      if (sync_in) begin
        locked <= 1'b1;
        count  <= FrameBeatW'(1);
      end else if (last_beat) begin
        locked <= 1'b0;
        count  <= '0;
      end else if (locked) begin
        count <= count + 1'b1;
      end
    end
  end

  // The push flags belong to the crossing. A sideband reset only stops new
  // frames, and the FIFO write side keeps every push whole until the core
  // half has been cleared.
  always_ff @(posedge sb_rx_clk or negedge sb_cross_rst_n) begin
    if (!sb_cross_rst_n) begin
      done_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      done_q <= pending_q && sync_in;
      drop_q <= (pending_q && !sync_in) || (locked && sync_in);
    end
  end

  // Data path, qualified by the control above
  always_ff @(posedge sb_rx_clk) begin
    shift <= {beat_bits, shift[SbFrameW-BeatBits-1:BeatBits]};
    if (last_beat) frame_q <= {beat_bits, shift};
  end

  // ===========================================================================
  // Check
  // ===========================================================================

  logic   [7:0] crc;
  logic         type_known;
  logic         push_valid;
  logic         push_ready;
  entry_t       push_entry;

  mc_crc8 #(
      .BYTES((SbFrameW - 8) / 8)
  ) u_crc (
      .data({frame_q.body, frame_q.ftype}),
      .crc (crc)
  );

  assign type_known       = frame_q.ftype inside {SB_CRED0, SB_CRED1, SB_CRED2, SB_TRAIN};

  // Frames cut short or left without a following sync count as bad frames
  assign push_valid       = done_q || drop_q;
  assign push_entry.bad   = drop_q || (crc != frame_q.crc) || !type_known;
  assign push_entry.ftype = frame_q.ftype;
  assign push_entry.body  = frame_q.body;

  // ===========================================================================
  // Crossing to the core
  // ===========================================================================

  logic   pop_valid;
  entry_t pop_entry;
  logic   push_alive;

  always_ff @(posedge sb_rx_clk or negedge sb_cross_rst_n) begin
    if (!sb_cross_rst_n) push_alive <= 1'b0;
    else push_alive <= 1'b1;
  end

  // The writer has no use for the FIFO level
  /* verilator lint_off PINCONNECTEMPTY */
  mc_async_fifo #(
      .WIDTH ($bits(entry_t)),
      .DEPTH (FrameFifoDepth),
      .STAGES(SyncStages)
  ) u_frame_fifo (
      .wclk  (sb_rx_clk),
      .wrst_n(sb_cross_rst_n),
      .wvalid(push_valid),
      .wready(push_ready),
      .wempty(),
      .wdata (push_entry),
      .rclk  (clk),
      .rrst_n(core_cross_rst_n),
      .rvalid(pop_valid),
      .rready(1'b1),
      .rdata (pop_entry)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Core outputs
  // ===========================================================================

  logic pop_normal;
  logic pop_train;

  assign pop_normal = pop_valid && !pop_entry.bad &&
                      (pop_entry.ftype inside {SB_CRED0, SB_CRED1, SB_CRED2});
  assign pop_train = pop_valid && !pop_entry.bad && (pop_entry.ftype == SB_TRAIN);

  // The acknowledge and credits hold the last good frame's values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret         <= '0;
      train_valid <= 1'b0;
      train_body  <= '0;
      crc_err_evt <= 1'b0;
    end else begin
      ret.valid      <= pop_normal;
      ret.nak        <= pop_normal && pop_entry.body.nak;
      ret.cred_valid <= '0;
      train_valid    <= pop_train;
      crc_err_evt    <= pop_valid && pop_entry.bad;
      if (pop_normal) begin
        ret.ack     <= pop_entry.body.ack;
        ret.cred[0] <= pop_entry.body.cred0;
        ret.cred[1] <= pop_entry.body.cred1;
        case (pop_entry.ftype)
          SB_CRED1: ret.cred_valid <= 2'b01;
          SB_CRED2: ret.cred_valid <= 2'b11;
          default:  ret.cred_valid <= 2'b00;
        endcase
      end
      if (pop_train) train_body <= pop_entry.body;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_frame_lost :
  assert property (@(posedge sb_rx_clk) disable iff (!sb_cross_rst_n)
      push_valid && push_alive |-> push_ready);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ret.valid, train_valid, crc_err_evt}
  ));

  a_nak_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ret.nak |-> ret.valid);

  a_cred_valid :
  assert property (@(posedge clk) disable iff (!rst_n) |ret.cred_valid |-> ret.valid);

  a_push_spacing :
  assert property (@(posedge sb_rx_clk) disable iff (!sb_local_rst_n) done_q |=> !done_q);

  a_push_single :
  assert property (@(posedge sb_rx_clk) disable iff (!sb_local_rst_n) !(done_q && drop_q));

endmodule
