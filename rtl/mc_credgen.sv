// =============================================================================
// mc_credgen.sv : receive credit generation and header credit updates
// =============================================================================

module mc_credgen
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG       = CFG_A,
    parameter  type         evt_t     = mc_rx_evt_t,
    parameter  type         upd_t     = mc_cred_upd_t,
    parameter  type         tbl_req_t = mc_tbl_req_t,
    localparam int unsigned N         = CFG.channels,
    localparam int unsigned UnusedW   = CFG.cred_bits - 1
) (
    input  logic                              clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only active, init and resume are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_link_ctl_t                      link,
    // Only share_shift is used
    input  mc_ctrl_t                          ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  evt_t                              evt,
    output logic         [N-1:0][UnusedW-1:0] unused,
    input  logic                              peer_nak,
    output upd_t         [  1:0]              hdr_cred,
    input  logic                              hdr_cred_take,
    input  tbl_req_t                          tbl_req,
    output logic         [ 15:0]              tbl_rdata
);

  localparam int unsigned CW = CFG.cred_bits;
  localparam int unsigned Slots = 6;
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;

  logic     [   CW-1:0] limit       [    N];
  logic                 init_apply;
  logic     [Slots-1:0] upd_valid;
  mc_chan_t             upd_chan    [Slots];
  logic     [Slots-1:0] upd_changed;
  logic     [      5:0] upd_step    [Slots];
  logic     [    N-1:0] pending;
  logic     [      1:0] queue_valid;
  mc_chan_t [      1:0] queue_chan;
  logic     [      1:0] queue_pop;
  mc_chan_t [      1:0] slot_chan;
  logic                 take_ok;

  // ===========================================================================
  // Per-channel state
  // ===========================================================================

  mc_credgen_state #(
      .CFG      (CFG),
      .evt_t    (evt_t),
      .tbl_req_t(tbl_req_t)
  ) u_state (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (link.init),
      .active     (link.active),
      .share_shift(ctrl.share_shift),
      .evt        (evt),
      .tbl_req    (tbl_req),
      .limit      (limit),
      .unused     (unused),
      .tbl_rdata  (tbl_rdata),
      .init_apply (init_apply),
      .upd_valid  (upd_valid),
      .upd_chan   (upd_chan),
      .upd_changed(upd_changed),
      .upd_step   (upd_step)
  );

  // ===========================================================================
  // Changed queue
  // ===========================================================================

  // Queues and slots restart with the initialized limits, a cycle after the
  // init pulse.
  mc_credgen_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init_apply),
      .upd_valid  (upd_valid),
      .upd_chan   (upd_chan),
      .upd_changed(upd_changed),
      .upd_step   (upd_step),
      .pop_valid  (queue_pop),
      .pop_chan   (slot_chan),
      .pending    (pending),
      .head_valid (queue_valid),
      .head_chan  (queue_chan)
  );

  // ===========================================================================
  // Header slots
  // ===========================================================================

  mc_credgen_slot #(
      .CFG(CFG)
  ) u_slot (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (link.active),
      .init       (init_apply),
      .resume     (link.resume),
      .peer_nak   (peer_nak),
      .take       (hdr_cred_take),
      .queue_valid(queue_valid),
      .queue_chan (queue_chan),
      .queue_pop  (queue_pop),
      .slot_chan  (slot_chan),
      .take_ok    (take_ok)
  );

  // The limit is read in the take cycle, so a header carries the newest value.
  // While the initialization is applied the limits are not yet valid, so the
  // pair carries zero, which the peer's freshly zeroed counters ignore, and
  // the take is not honoured.
  logic [N-1:0][CW-1:0] limit_table;

  always_comb for (int c = 0; c < N; c++) limit_table[c] = limit[c];

  for (genvar k = 0; k < 2; k++) begin : g_offer
    logic [CW-1:0] offered;

    mc_credgen_read #(
        .Entries(N),
        .Width  (CW)
    ) u_read_limit (
        .entries(limit_table),
        .index  (slot_chan[k][ChanIdxW-1:0]),
        .data   (offered)
    );

    assign hdr_cred[k].chan  = slot_chan[k];
    assign hdr_cred[k].limit = init_apply ? '0 : offered;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [CW-1:0] sent  [N];
  logic [ N-1:0] swept;

  // Build B queues no channel at initialization and relies on the sweep, so
  // only channels sent since then are checked there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) sent[c] <= CW'(DefResvCells);
      swept <= '1;
    end else if (init_apply) begin
      swept <= '0;
    end else if (take_ok) begin
      for (int k = 0; k < 2; k++) begin
        sent[slot_chan[k][ChanIdxW-1:0]]  <= limit[slot_chan[k][ChanIdxW-1:0]];
        swept[slot_chan[k][ChanIdxW-1:0]] <= 1'b1;
      end
    end
  end

  // R is counted from the receive and release fields of the events, in the
  // cycle the update stage applies them, so that L - R is checked apart from U.
  // A discard counts as received, and L rises with it, so L - R stays.
  /* verilator lint_off UNUSEDSIGNAL */
  evt_t          evt_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CW-1:0] received     [N];
  logic [CW-1:0] received_next[N];

  always_comb begin
    for (int c = 0; c < N; c++) received_next[c] = received[c];
    for (int k = 0; k < 2; k++) begin
      if (evt_seen.recv_valid[k]) received_next[evt_seen.recv_chan[k][ChanIdxW-1:0]] += CW'(1);
    end
    if (evt_seen.rel_valid)
      received_next[evt_seen.rel_chan[ChanIdxW-1:0]] += CW'(evt_seen.rel_count);
    if (init_apply) for (int c = 0; c < N; c++) received_next[c] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_seen <= '0;
      for (int c = 0; c < N; c++) received[c] <= '0;
    end else begin
      evt_seen <= evt;
      for (int c = 0; c < N; c++) received[c] <= received_next[c];
    end
  end

  for (genvar c = 0; c < N; c++) begin : g_check
    logic [CW-1:0] left;

    assign left = limit[c] - received[c];

    a_unsent_limit_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      limit[c] != sent[c] && (CFG.sideband == 0 || swept[c]) |-> pending[c]);

    // L - R stays below 2,048, so a fall below zero sets its top bit
    a_unused_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n) !left[CW-1]);
  end
`endif

endmodule
