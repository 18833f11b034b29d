// =============================================================================
// mc_sbfc_tx.sv : build B sideband framer
// =============================================================================

module mc_sbfc_tx
  import mc_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Widths come from the package, the same for every build
    parameter mc_cfg_t CFG = CFG_B
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                       clk,
    /* verilator lint_off SYNCASYNCNET */
    // Also feeds the crossing reset synchronizers and disables assertions
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the activity level and the initialization pulse matter here
    input  mc_link_ctl_t               link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mc_seq_t                    exp_seq,
    input  logic                       nak_req,
    output logic                       nak_sent,
    input  mc_cred_upd_t [        1:0] hdr_cred,
    output logic                       hdr_cred_take,
    input  logic                       train_en,
    input  mc_sb_body_t                train_body,
    input  logic                       sb_clk,
    input  logic                       sb_rst_n,
    output logic                       sb_tx_clk,
    output logic                       sb_tx_sync,
    output logic         [SbWires-1:0] sb_tx_data
);

  localparam int unsigned SyncStages = 2;
  localparam int unsigned CredFifoDepth = 2;
  localparam int unsigned FrameBeats = SbFrameW / (2 * SbWires);
  localparam int unsigned FrameBeatW = $clog2(FrameBeats);
  localparam logic [FrameBeatW-1:0] PrepBeat = FrameBeatW'(FrameBeats - 2);
  localparam logic [FrameBeatW-1:0] LoadBeat = FrameBeatW'(FrameBeats - 1);

  // The acknowledge must sit in the synchronizer for this many sideband
  // cycles after a reset, or after training, before a normal frame uses it.
  localparam int unsigned AckLoadCycles = SyncStages + 2;
  localparam int unsigned AckLoadW = $clog2(AckLoadCycles + 1);

  typedef logic [SeqW-1:0] gray_t;

  function automatic gray_t to_gray(mc_seq_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic mc_seq_t from_gray(gray_t gray);
    mc_seq_t value;
    value[SeqW-1] = gray[SeqW-1];
    for (int i = SeqW - 2; i >= 0; i--) value[i] = value[i+1] ^ gray[i];
    return value;
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic core_cross_sync_n;
  /* verilator lint_off SYNCASYNCNET */
  // Also disables the assertions of the core half
  logic core_cross_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic cross_rst_in_n;
  logic sb_cross_rst_n;
  logic sb_local_rst_n;

  // Core half of the crossings. A sideband reset enters through a
  // synchronizer, so the core half enters reset at a clk edge and nak_sent
  // and hdr_cred_take never fall inside a cycle. The AND with rst_n only
  // matters in simulation, where the chain starts at random.
  mc_sync_bit #(
      .STAGES   (SyncStages),
      .RESET_VAL(1'b0)
  ) u_core_cross_rst (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sb_rst_n),
      .q    (core_cross_sync_n)
  );

  assign core_cross_rst_n = core_cross_sync_n && rst_n;

  // Sideband half, cleared at once by either reset. It leaves reset only
  // after the core half has, so it never sees the core half being cleared.
  assign cross_rst_in_n   = sb_rst_n && core_cross_rst_n;

  mc_sync_reset #(
      .STAGES(SyncStages)
  ) u_sb_cross_rst (
      .clk      (sb_clk),
      .rst_in_n (cross_rst_in_n),
      .rst_out_n(sb_cross_rst_n)
  );

  mc_sync_reset #(
      .STAGES(SyncStages)
  ) u_sb_local_rst (
      .clk      (sb_clk),
      .rst_in_n (sb_rst_n),
      .rst_out_n(sb_local_rst_n)
  );

  // ===========================================================================
  // Acknowledge crossing
  // ===========================================================================

  // The Gray register is reset by the core alone. After a sideband reset it
  // keeps tracking exp_seq, so the synchronizer reloads a real value.
  gray_t   ack_gray;
  gray_t   ack_gray_sb;
  mc_seq_t ack_sb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_gray <= '0;
    else ack_gray <= to_gray(exp_seq);
  end

  mc_sync_bus #(
      .WIDTH (SeqW),
      .STAGES(SyncStages)
  ) u_ack_sync (
      .clk  (sb_clk),
      .rst_n(sb_cross_rst_n),
      .d    (ack_gray),
      .q    (ack_gray_sb)
  );

  assign ack_sb = from_gray(ack_gray_sb);

  // ===========================================================================
  // NAK crossing
  // ===========================================================================

  logic nak_ready;
  logic nak_pending;
  logic nak_take;
  logic nak_data_unused;

  mc_sync_handshake #(
      .WIDTH (1),
      .STAGES(SyncStages)
  ) u_nak_handshake (
      .src_clk  (clk),
      .src_rst_n(core_cross_rst_n),
      .src_valid(nak_req),
      .src_ready(nak_ready),
      .src_data (1'b1),
      .dst_clk  (sb_clk),
      .dst_rst_n(sb_cross_rst_n),
      .dst_valid(nak_pending),
      .dst_ready(nak_take),
      .dst_data (nak_data_unused)
  );

  assign nak_sent = nak_req && nak_ready;

  // ===========================================================================
  // Training crossing
  // ===========================================================================

  mc_sb_body_t train_sent;
  logic        train_primed;
  logic        train_ready;
  logic        train_change;
  logic        train_arrive;
  mc_sb_body_t train_cross;
  mc_sb_body_t train_body_sb;
  logic        train_loaded;
  logic        train_en_sb;

  // The first body after a reset crosses even when it equals the reset
  // value of train_sent, because no frame leaves until one has arrived.
  assign train_change = (train_body != train_sent) || !train_primed;

  always_ff @(posedge clk or negedge core_cross_rst_n) begin
    if (!core_cross_rst_n) begin
      train_sent   <= '0;
      train_primed <= 1'b0;
    end else if (train_change && train_ready) begin
      train_sent   <= train_body;
      train_primed <= 1'b1;
    end
  end

  mc_sync_handshake #(
      .WIDTH (SbBodyW),
      .STAGES(SyncStages)
  ) u_train_handshake (
      .src_clk  (clk),
      .src_rst_n(core_cross_rst_n),
      .src_valid(train_change),
      .src_ready(train_ready),
      .src_data (train_body),
      .dst_clk  (sb_clk),
      .dst_rst_n(sb_cross_rst_n),
      .dst_valid(train_arrive),
      .dst_ready(1'b1),
      .dst_data (train_cross)
  );

  always_ff @(posedge sb_clk or negedge sb_cross_rst_n) begin
    if (!sb_cross_rst_n) begin
      train_body_sb <= '0;
      train_loaded  <= 1'b0;
    end else if (train_arrive) begin
      train_body_sb <= train_cross;
      train_loaded  <= 1'b1;
    end
  end

  mc_sync_bit #(
      .STAGES   (SyncStages),
      .RESET_VAL(1'b0)
  ) u_train_en_sync (
      .clk  (sb_clk),
      .rst_n(sb_cross_rst_n),
      .d    (train_en),
      .q    (train_en_sb)
  );

  // ===========================================================================
  // Credit FIFO
  // ===========================================================================

  typedef struct packed {
    logic               epoch;
    mc_cred_upd_t [1:0] pair;
  } cred_entry_t;

  logic        epoch;
  logic        epoch_sb;
  logic        cred_push_valid;
  logic        cred_push_ready;
  logic        cred_fifo_empty;
  logic        cred_valid_sb;
  logic        cred_stale;
  logic        cred_current;
  logic        cred_pop;
  cred_entry_t cred_push;
  cred_entry_t cred_head;

  // Each link.init starts a new epoch. Entries of an older epoch are dropped
  // on the sideband side, so no limit of the old epoch reaches the new one.
  // The epoch bit arrives well before the next normal frame, because
  // link.init comes while train_en is high.
  always_ff @(posedge clk or negedge core_cross_rst_n) begin
    if (!core_cross_rst_n) epoch <= 1'b0;
    else if (link.init) epoch <= !epoch;
  end

  mc_sync_bit #(
      .STAGES   (SyncStages),
      .RESET_VAL(1'b0)
  ) u_epoch_sync (
      .clk  (sb_clk),
      .rst_n(sb_cross_rst_n),
      .d    (epoch),
      .q    (epoch_sb)
  );

  // A pair is taken only into an empty FIFO, so it never waits behind
  // another one. The second entry is never used.
  assign cred_push_valid = link.active && !link.init && cred_fifo_empty;
  assign hdr_cred_take   = cred_push_valid && cred_push_ready;
  assign cred_push.epoch = epoch;
  assign cred_push.pair  = hdr_cred;

  mc_async_fifo #(
      .WIDTH ($bits(cred_entry_t)),
      .DEPTH (CredFifoDepth),
      .STAGES(SyncStages)
  ) u_cred_fifo (
      .wclk  (clk),
      .wrst_n(core_cross_rst_n),
      .wvalid(cred_push_valid),
      .wready(cred_push_ready),
      .wempty(cred_fifo_empty),
      .wdata (cred_push),
      .rclk  (sb_clk),
      .rrst_n(sb_cross_rst_n),
      .rvalid(cred_valid_sb),
      .rready(cred_pop),
      .rdata (cred_head)
  );

  assign cred_stale   = cred_valid_sb && (cred_head.epoch != epoch_sb);
  assign cred_current = cred_valid_sb && (cred_head.epoch == epoch_sb);

  // ===========================================================================
  // Readiness for normal frames
  // ===========================================================================

  logic [AckLoadW-1:0] ack_load_count;
  logic                ack_loaded;
  logic                cred_seen;
  logic                normal_ok;

  always_ff @(posedge sb_clk or negedge sb_cross_rst_n) begin
    if (!sb_cross_rst_n) ack_load_count <= '0;
    else if (train_en_sb) ack_load_count <= '0;
    else if (!ack_loaded) ack_load_count <= ack_load_count + 1'b1;
  end

  assign ack_loaded = ack_load_count == AckLoadW'(AckLoadCycles);

  always_ff @(posedge sb_clk or negedge sb_cross_rst_n) begin
    if (!sb_cross_rst_n) cred_seen <= 1'b0;
    else if (cred_current) cred_seen <= 1'b1;
  end

  assign normal_ok = train_loaded && ack_loaded && (cred_seen || cred_current) && !train_en_sb;

  // ===========================================================================
  // Frame build
  // ===========================================================================

  logic         [FrameBeatW-1:0] beat;
  logic                          prep;
  logic                          load;
  logic                          fill_q;
  logic                          started;
  mc_sb_type_e                   type_q;
  mc_sb_body_t                   body_q;
  mc_sb_body_t                   body_next;
  mc_sb_type_e                   type_next;
  logic         [           7:0] crc;
  mc_sb_frame_t                  frame;
  logic         [  SbFrameW-1:0] shift_q;

  assign prep     = beat == PrepBeat;
  assign load     = beat == LoadBeat;
  assign nak_take = prep && normal_ok && nak_pending;
  assign cred_pop = cred_stale || (prep && normal_ok && cred_current);

  always_comb begin
    body_next = '0;
    type_next = SB_TRAIN;
    if (normal_ok) begin
      body_next.ack = ack_sb;
      body_next.nak = nak_pending;
      if (cred_current) begin
        type_next       = SB_CRED2;
        body_next.cred0 = cred_head.pair[0];
        body_next.cred1 = cred_head.pair[1];
      end else begin
        type_next = SB_CRED0;
      end
    end else begin
      body_next = train_body_sb;
    end
  end

  // A frame slot stays empty until the training body has crossed after a
  // reset of the crossing. Sync and data stay low for the slot, and the
  // deframer drops the frame before it for the missing sync.
  always_ff @(posedge sb_clk or negedge sb_local_rst_n) begin
    if (!sb_local_rst_n) begin
      beat   <= '0;
      fill_q <= 1'b0;
      type_q <= SB_NONE;
      body_q <= '0;
    end else begin
      beat <= beat + 1'b1;
      if (prep) begin
        fill_q <= train_loaded;
        type_q <= type_next;
        body_q <= body_next;
      end
    end
  end

  mc_crc8 #(
      .BYTES((SbFrameW - 8) / 8)
  ) u_crc (
      .data({body_q, type_q}),
      .crc (crc)
  );

  assign frame.crc   = crc;
  assign frame.body  = body_q;
  assign frame.ftype = type_q;

  // ===========================================================================
  // Serializer
  // ===========================================================================

  logic sync_next;

  always_ff @(posedge sb_clk or negedge sb_local_rst_n) begin
    if (!sb_local_rst_n) begin
      started <= 1'b0;
      shift_q <= '0;
    end else if (load) begin
      started <= fill_q;
      shift_q <= fill_q ? frame : '0;
    end else begin
      shift_q <= shift_q >> (2 * SbWires);
    end
  end

  assign sync_next = started && (beat == '0);

  mc_ddr_out #(
      .WIDTH(SbWires + 1)
  ) u_data_out (
      .clk   (sb_clk),
      .rst_n (sb_local_rst_n),
      .d_rise({sync_next, shift_q[SbWires-1:0]}),
      .d_fall({sync_next, shift_q[2*SbWires-1:SbWires]}),
      .q     ({sb_tx_sync, sb_tx_data})
  );

  // The forwarded clock keeps running through a reset, so that the far side
  // can leave its own sideband reset.
  mc_ddr_out #(
      .WIDTH(1)
  ) u_clock_out (
      .clk   (sb_clk),
      .rst_n (1'b1),
      .d_rise(1'b1),
      .d_fall(1'b0),
      .q     (sb_tx_clk)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_nak_sent_req :
  assert property (@(posedge clk) nak_sent |-> nak_req);

  a_nak_quiet_in_reset :
  assert property (@(posedge clk) !core_cross_rst_n |-> !nak_sent);

  a_cred_quiet_in_reset :
  assert property (@(posedge clk) !core_cross_rst_n |-> !hdr_cred_take);

  a_cred_active :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_cred_take |-> link.active);

  a_frame_cadence :
  assert property (@(posedge sb_clk) disable iff (!sb_local_rst_n) load |=> beat == '0);

  a_normal_ready :
  assert property (@(posedge sb_clk) disable iff (!sb_local_rst_n)
      prep && (type_next != SB_TRAIN) |-> ack_loaded && !train_en_sb);

  a_nak_only_normal :
  assert property (@(posedge sb_clk) disable iff (!sb_cross_rst_n)
      nak_take |-> prep && (type_next != SB_TRAIN));

  a_no_stale_pair :
  assert property (@(posedge sb_clk) disable iff (!sb_cross_rst_n)
      prep && normal_ok && cred_pop |-> cred_head.epoch == epoch_sb);

  a_empty_slot :
  assert property (@(posedge sb_clk) disable iff (!sb_local_rst_n)
      prep && !train_loaded |=> !fill_q);

  a_type_known :
  assert property (@(posedge sb_clk) disable iff (!sb_local_rst_n)
      started |-> type_q inside {SB_CRED0, SB_CRED2, SB_TRAIN});

endmodule
