// =============================================================================
// mc_sched.sv : transmit record scheduler
// =============================================================================

module mc_sched
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type grant_t = mc_grant_t,
    parameter type byp_t = mc_bypass_req_t,
    parameter type ret_t = mc_ret_t,
    parameter type tbl_req_t = mc_tbl_req_t,
    localparam int unsigned N = CFG.channels
) (
    input  logic                 clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mc_link_ctl_t         link,
    input  mc_ctrl_t             ctrl,
    input  logic                 stage_valid,
    input  mc_chan_t             stage_chan,
    input  logic                 stage_two,
    input  logic         [N-1:0] head_lat,
    input  logic         [N-1:0] head_two_ok,
    input  logic                 byp_valid,
    input  byp_t                 byp_req,
    output logic                 byp_gnt,
    output logic                 grant_valid,
    output grant_t               grant,
    output logic         [N-1:0] grant_onehot,
    input  logic         [  1:0] lat_pop,
    input  logic         [  1:0] bulk_pop,
    input  logic         [N-1:0] bulk_busy,
    input  ret_t                 ret,
    output logic         [N-1:0] credit_two,
    input  tbl_req_t             tbl_req,
    output logic         [ 15:0] tbl_rdata
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned QueueW = $clog2(CFG.pack_queue_depth + 1);
  localparam int unsigned RecCharge = CellBytes + RecHdrBytes;
  localparam int unsigned MaskDepth = 4;
  localparam int unsigned BankChans = (N < 32) ? N : 32;
  localparam int unsigned Banks = N / BankChans;

  localparam logic [QueueW-1:0] QueueFull = QueueW'(CFG.pack_queue_depth);

  typedef logic [QueueW-1:0] qcred_t;
  typedef logic [ChanIdxW-1:0] idx_t;

  if (Banks * BankChans != N) begin : g_bank_size_check
    $error("mc_sched: the channel count must be a multiple of the bank size");
  end

  // ===========================================================================
  // Credit counters
  // ===========================================================================

  logic     [N-1:0] ge1;
  logic     [N-1:0] ge2;
  logic     [N-1:0] take_one;
  logic     [N-1:0] take_two;
  logic     [N-1:0] cred_busy;
  logic             rel_valid;
  mc_chan_t         rel_chan;
  logic     [N-1:0] rel_onehot;
  logic     [  4:0] rel_m1;
  logic             rel_fire;

  mc_txcred #(
      .CFG  (CFG),
      .ret_t(ret_t)
  ) u_txcred (
      .clk       (clk),
      .rst_n     (rst_n),
      .link      (link),
      .ctrl      (ctrl),
      .ret       (ret),
      .take_one  (take_one),
      .take_two  (take_two),
      .busy      (cred_busy),
      .rel_issue (rel_fire),
      .ge1       (ge1),
      .ge2       (ge2),
      .rel_valid (rel_valid),
      .rel_chan  (rel_chan),
      .rel_onehot(rel_onehot),
      .rel_m1    (rel_m1)
  );

  assign credit_two = ge2;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic     [MaskDepth-1:0] order_valid_q;
  idx_t     [MaskDepth-1:0] order_chan_q;

  qcred_t                   lat_cred_q;
  qcred_t                   bulk_cred_q;
  logic                     grant_valid_q;
  logic                     grant_prev_q;
  mc_chan_t                 grant_chan_q;
  logic                     grant_two_q;
  logic                     grant_lat_q;
  logic                     grant_rel_q;
  logic     [          4:0] grant_rel_m1_q;

  // ===========================================================================
  // Request bitmaps
  // ===========================================================================

  logic     [        N-1:0] has_one;
  logic     [        N-1:0] has_two;
  logic     [        N-1:0] staged;
  logic     [        N-1:0] order_mask;
  logic     [        N-1:0] lat_eff;
  logic     [        N-1:0] ready;
  logic     [        N-1:0] lat_req;
  logic     [        N-1:0] bulk_req;
  logic     [        N-1:0] pair_ok;
  logic     [        N-1:0] drr_pos;
  logic     [        N-1:0] drr_req;
  qcred_t                   lat_cred;
  qcred_t                   bulk_cred;
  logic                     lat_room1;
  logic                     lat_room2;
  logic                     bulk_room1;
  logic                     bulk_room2;
  logic                     enable;

  // Pops count in the cycle they arrive, because mc_pack registers them and
  // their places are already free. Counted a cycle later, eight places carry
  // only 1.5 records a cycle, below the packer's rate.
  //
  // The link enable and the one-record queue room are scalars. They are
  // applied at the roots of the pick trees, not at every leaf, to keep the
  // link and pop ports off the tree paths.
  assign enable     = link.active && !link.init;
  assign lat_cred   = lat_cred_q + qcred_t'(lat_pop);
  assign bulk_cred  = bulk_cred_q + qcred_t'(bulk_pop);
  assign lat_room1  = lat_cred != '0;
  assign lat_room2  = lat_cred > qcred_t'(1);
  assign bulk_room1 = bulk_cred != '0;
  assign bulk_room2 = bulk_cred > qcred_t'(1);

  logic [MaskDepth-1:0][N-1:0] order_hit;

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N),
      .Sources(MaskDepth)
  ) u_order_hot (
      .valid(order_valid_q),
      .index(order_chan_q),
      .hit  (order_hit)
  );

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N)
  ) u_stage_hot (
      .valid(stage_valid),
      .index(stage_chan),
      .hit  (staged)
  );

  always_comb begin
    order_mask = bulk_busy;
    for (int d = 0; d < MaskDepth; d++) order_mask = order_mask | order_hit[d];

    lat_eff = head_lat & ~order_mask;
    ready = has_one & ge1;
    lat_req = ready & lat_eff;
    bulk_req = ready & ~lat_eff;
    pair_ok  = has_two & ge2 & head_two_ok &
        ((lat_eff & {N{lat_room2}}) | (~lat_eff & {N{bulk_room2}}));
    drr_req = bulk_req & drr_pos;
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  idx_t lat_idx;
  logic lat_found;
  logic lat_nonempty;
  idx_t bulk_idx;
  idx_t pick_idx;
  logic lat_two;
  logic bulk_two;
  logic lat_any;
  logic drr_any;
  logic bulk_found;
  logic bulk_any;
  logic refill;
  logic pick_any;
  logic pick_two;
  logic fire;
  logic lat_fire;
  logic bulk_fire;
  logic byp_ok;

  mc_sched_rr #(
      .N        (N),
      .KEEP_LAST(1'b0),
      .TWO_POOLS(1'b0)
  ) u_lat_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (link.init),
      .req_first (lat_req),
      .req_second('0),
      .data      (pair_ok),
      .advance   (lat_fire),
      .any_first (lat_found),
      .any       (lat_nonempty),
      .idx       (lat_idx),
      .data_pick (lat_two)
  );

  // Channels with deficit left go first. A new DRR round starts when none of
  // them requests, and the pick is then made among every bulk request.
  mc_sched_rr #(
      .N        (N),
      .KEEP_LAST(1'b1),
      .TWO_POOLS(1'b1)
  ) u_bulk_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (link.init),
      .req_first (drr_req),
      .req_second(bulk_req),
      .data      (pair_ok),
      .advance   (bulk_fire),
      .any_first (drr_any),
      .any       (bulk_found),
      .idx       (bulk_idx),
      .data_pick (bulk_two)
  );

  assign lat_any   = lat_found && lat_room1;
  assign bulk_any  = bulk_found && bulk_room1;
  assign refill    = !drr_any;
  assign pick_idx  = lat_any ? lat_idx : bulk_idx;
  assign pick_any  = lat_any || bulk_any;
  assign pick_two  = lat_any ? lat_two : bulk_two;
  assign fire      = pick_any && enable && !byp_ok;
  assign lat_fire  = fire && lat_any;
  assign bulk_fire = fire && !lat_any;

  // ===========================================================================
  // Bypass answer
  // ===========================================================================

  // A bypass lands on rec_out one cycle after its grant, so it must not meet a
  // RAM grant issued in this cycle or the one before. A latency bypass held
  // back only by such a grant stops new picks and releases until the slot
  // frees, which takes at most two cycles.

  // byp_gnt gates the txbuf write in its own cycle. Keep the 256-way pick out
  // of it and test the request bitmaps with plain ORs.

  idx_t byp_idx;
  logic byp_in_range;
  logic byp_credit;
  logic byp_room;
  logic byp_first;
  logic slot_free;

  assign byp_idx = idx_t'(byp_req.chan);
  assign byp_in_range = int'(byp_req.chan) < N;
  assign byp_credit = byp_req.two ? ge2[byp_idx] : ge1[byp_idx];
  assign byp_room     = byp_req.lat ? (byp_req.two ? lat_room2 : lat_room1) :
      (byp_req.two ? bulk_room2 : bulk_room1);
  assign byp_first = byp_req.lat ? !lat_any : !pick_any;
  assign slot_free = !grant_valid_q && !grant_prev_q;

  assign byp_ok = byp_valid && enable && byp_in_range && byp_first && !order_mask[byp_idx] &&
      byp_credit && byp_room;
  assign byp_gnt = byp_ok && slot_free;

  // ===========================================================================
  // Release grant
  // ===========================================================================

  assign rel_fire = enable && rel_valid && !pick_any && !byp_ok && bulk_room1;

  // ===========================================================================
  // Per-channel updates from the one-hot grant
  // ===========================================================================

  logic [N-1:0] grant_hit;
  logic [N-1:0] byp_hit;
  logic         order_push;
  idx_t         order_chan;

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N)
  ) u_grant_hot (
      .valid(fire),
      .index(pick_idx),
      .hit  (grant_hit)
  );

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N)
  ) u_byp_hot (
      .valid(byp_gnt),
      .index(byp_idx),
      .hit  (byp_hit)
  );

  assign take_one  = (grant_hit & {N{!pick_two}}) | (byp_hit & {N{!byp_req.two}});
  assign take_two  = (grant_hit & {N{pick_two}}) | (byp_hit & {N{byp_req.two}});

  // Records in flight do not hold off a release, or a release record would
  // restart its own channel's idle time.
  assign cred_busy = has_one | staged;

  // ===========================================================================
  // Channel banks
  // ===========================================================================

  // Staged counts, deficits and quanta sit in banks of 32 channels, written
  // from the one-hot stage, pick and table decodes, so that synthesis maps
  // several mid-sized modules instead of one module of every channel.
  logic [N-1:0] quantum_wr;
  logic [N-1:0] quantum_rd;
  logic [ 15:0] quantum_wdata;
  logic [ 15:0] bank_rdata   [Banks];
  logic [ 15:0] quantum_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mc_sched_bank #(
        .CFG  (CFG),
        .CHANS(BankChans)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .init         (link.init),
        .stage_hit    (staged[b*BankChans+:BankChans]),
        .stage_two    (stage_two),
        .grant_hit    (grant_hit[b*BankChans+:BankChans]),
        .grant_two    (pick_two),
        .grant_bulk   (bulk_fire),
        .grant_refill (bulk_fire && refill),
        .bulk_req     (bulk_req[b*BankChans+:BankChans]),
        .quantum_wr   (quantum_wr[b*BankChans+:BankChans]),
        .quantum_wdata(quantum_wdata),
        .quantum_rd   (quantum_rd[b*BankChans+:BankChans]),
        .quantum_rdata(bank_rdata[b]),
        .has_one      (has_one[b*BankChans+:BankChans]),
        .has_two      (has_two[b*BankChans+:BankChans]),
        .drr_pos      (drr_pos[b*BankChans+:BankChans])
    );
  end

  always_comb begin
    quantum_rdata = '0;
    for (int b = 0; b < Banks; b++) quantum_rdata |= bank_rdata[b];
  end

  // Order masks cover the txbuf read pipeline until pack raises bulk_busy.
  // At most one channel enters per cycle.
  assign order_push = bulk_fire || (byp_gnt && !byp_req.lat) || rel_fire;
  assign order_chan = bulk_fire ? pick_idx : (rel_fire ? idx_t'(rel_chan) : byp_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < MaskDepth; d++) begin
        order_valid_q[d] <= 1'b0;
        order_chan_q[d]  <= '0;
      end
    end else if (link.init) begin
      for (int d = 0; d < MaskDepth; d++) order_valid_q[d] <= 1'b0;
    end else begin
      order_valid_q[0] <= order_push;
      order_chan_q[0]  <= order_chan;
      for (int d = 1; d < MaskDepth; d++) begin
        order_valid_q[d] <= order_valid_q[d-1];
        order_chan_q[d]  <= order_chan_q[d-1];
      end
    end
  end

  // ===========================================================================
  // Pack queue credits
  // ===========================================================================

  logic [1:0] lat_used;
  logic [1:0] bulk_used;
  logic [1:0] fire_count;
  logic [1:0] byp_count;

  always_comb begin
    fire_count = pick_two ? 2'd2 : 2'd1;
    byp_count  = byp_req.two ? 2'd2 : 2'd1;
    lat_used   = '0;
    bulk_used  = '0;
    if (lat_fire) lat_used = fire_count;
    if (bulk_fire) bulk_used = fire_count;
    if (rel_fire) bulk_used = 2'd1;
    if (byp_gnt && byp_req.lat) lat_used = byp_count;
    if (byp_gnt && !byp_req.lat) bulk_used = byp_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_cred_q  <= QueueFull;
      bulk_cred_q <= QueueFull;
    end else if (link.init) begin
      lat_cred_q  <= QueueFull;
      bulk_cred_q <= QueueFull;
    end else begin
      lat_cred_q  <= lat_cred - qcred_t'(lat_used);
      bulk_cred_q <= bulk_cred - qcred_t'(bulk_used);
    end
  end

  // ===========================================================================
  // Grant register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q  <= 1'b0;
      grant_prev_q   <= 1'b0;
      grant_chan_q   <= '0;
      grant_two_q    <= 1'b0;
      grant_lat_q    <= 1'b0;
      grant_rel_q    <= 1'b0;
      grant_rel_m1_q <= '0;
    end else begin
      grant_valid_q <= fire || rel_fire;
      grant_prev_q  <= grant_valid_q && !link.init;
      if (fire || rel_fire) begin
        grant_chan_q   <= fire ? mc_chan_t'(pick_idx) : rel_chan;
        grant_two_q    <= fire && pick_two;
        grant_lat_q    <= lat_fire;
        grant_rel_q    <= rel_fire;
        grant_rel_m1_q <= rel_fire ? rel_m1 : '0;
      end
    end
  end

  // grant.chan again as one flop per channel, which the staging buffer uses
  // to select the granted channel's state without a 256-way multiplexer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_onehot <= '0;
    else if (fire) grant_onehot <= grant_hit;
    else if (rel_fire) grant_onehot <= rel_onehot;
  end

  assign grant_valid = grant_valid_q;

  always_comb begin
    grant        = '0;
    grant.chan   = grant_chan_q;
    grant.two    = grant_two_q;
    grant.lat    = grant_lat_q;
    grant.rel    = grant_rel_q;
    grant.rel_m1 = grant_rel_m1_q;
  end

  // ===========================================================================
  // Quantum table
  // ===========================================================================

  // A quantum below the charge of a two-record grant is stored as that charge.
  // A smaller one lets a channel lose deficit every round until it wraps.
  localparam logic [15:0] QuantumMin = 16'(2 * RecCharge);

  logic tbl_mine;

  assign tbl_mine      = (tbl_req.tbl == TBL_QUANTUM) && (int'(tbl_req.chan) < N);
  assign quantum_wdata = (tbl_req.wdata < QuantumMin) ? QuantumMin : tbl_req.wdata;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N)
  ) u_table_hot (
      .valid(1'b1),
      .index(tbl_req.chan),
      .hit  (quantum_rd)
  );

  assign quantum_wr = quantum_rd & {N{tbl_mine && tbl_req.wr}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tbl_rdata <= '0;
    else if (tbl_mine && tbl_req.rd) tbl_rdata <= quantum_rdata;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_hit));

  assert property (@(posedge clk) disable iff (!rst_n)
      (lat_nonempty == (lat_req != '0)) && (bulk_found == (bulk_req != '0)));

  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> rel_onehot == (N'(1) << idx_t'(rel_chan)));

  assert property (@(posedge clk) disable iff (!rst_n) byp_gnt |-> byp_valid);

  assert property (@(posedge clk) disable iff (!rst_n) !(byp_gnt && grant_valid));

  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> !byp_gnt);

  logic lat_byp_wait;

  assign lat_byp_wait = byp_ok && byp_req.lat;

  assert property (@(posedge clk) disable iff (!rst_n)
      lat_byp_wait ##1 lat_byp_wait ##1 lat_byp_wait |-> byp_gnt);

  assert property (@(posedge clk) disable iff (!rst_n) byp_gnt |-> !fire && !rel_fire);

  assert property (@(posedge clk) disable iff (!rst_n) !(fire && rel_fire));

  assert property (@(posedge clk) disable iff (!rst_n)
      (lat_cred <= QueueFull) && (bulk_cred <= QueueFull));

  assert property (@(posedge clk) disable iff (!rst_n)
      (qcred_t'(lat_used) <= lat_cred) && (qcred_t'(bulk_used) <= bulk_cred));

  assert property (@(posedge clk) disable iff (!rst_n) lat_fire |-> (grant_hit & order_mask) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      byp_gnt |-> !order_mask[byp_idx] && !bulk_busy[byp_idx]);

endmodule
