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
    input  logic         [  1:0] lat_pop,
    input  logic         [  1:0] bulk_pop,
    input  logic         [N-1:0] bulk_busy,
    input  ret_t                 ret,
    input  tbl_req_t             tbl_req,
    output logic         [ 15:0] tbl_rdata
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned CountW = $clog2(CFG.tx_cells + 1);
  localparam int unsigned QueueW = $clog2(CFG.pack_queue_depth + 1);
  localparam int unsigned DeficitW = 18;
  localparam int unsigned RecCharge = CellBytes + RecHdrBytes;
  localparam int unsigned MaskDepth = 4;

  localparam logic [QueueW-1:0] QueueFull = QueueW'(CFG.pack_queue_depth);

  typedef logic [CountW-1:0] count_t;
  typedef logic [QueueW-1:0] qcred_t;
  typedef logic signed [DeficitW-1:0] deficit_t;
  typedef logic [ChanIdxW-1:0] idx_t;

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

  // ===========================================================================
  // Registers
  // ===========================================================================

  count_t           count_q        [        N];
  deficit_t         deficit_q      [        N];
  logic     [ 15:0] quantum_q      [        N];
  logic     [N-1:0] order_q        [MaskDepth];
  qcred_t           lat_cred_q;
  qcred_t           bulk_cred_q;
  logic             grant_valid_q;
  logic             grant_prev_q;
  mc_chan_t         grant_chan_q;
  logic             grant_two_q;
  logic             grant_lat_q;
  logic             grant_rel_q;
  logic     [  4:0] grant_rel_m1_q;

  // ===========================================================================
  // Request bitmaps
  // ===========================================================================

  logic     [N-1:0] has_one;
  logic     [N-1:0] has_two;
  logic     [N-1:0] staged;
  logic     [N-1:0] order_mask;
  logic     [N-1:0] lat_eff;
  logic     [N-1:0] ready;
  logic     [N-1:0] lat_req;
  logic     [N-1:0] bulk_req;
  logic     [N-1:0] pair_ok;
  logic     [N-1:0] drr_pos;
  logic     [N-1:0] drr_req;
  logic             lat_room1;
  logic             lat_room2;
  logic             bulk_room1;
  logic             bulk_room2;
  logic             enable;

  assign enable     = link.active && !link.init;
  assign lat_room1  = lat_cred_q != '0;
  assign lat_room2  = lat_cred_q > qcred_t'(1);
  assign bulk_room1 = bulk_cred_q != '0;
  assign bulk_room2 = bulk_cred_q > qcred_t'(1);

  always_comb begin
    order_mask = bulk_busy;
    for (int d = 0; d < MaskDepth; d++) order_mask |= order_q[d];

    for (int c = 0; c < N; c++) begin
      has_one[c] = count_q[c] != '0;
      has_two[c] = count_q[c] > count_t'(1);
      drr_pos[c] = !deficit_q[c][DeficitW-1] && (deficit_q[c] != '0);
      staged[c]  = stage_valid && (stage_chan == mc_chan_t'(c));
    end

    lat_eff = head_lat & ~order_mask;
    ready = has_one & ge1 & {N{enable}};
    lat_req = ready & lat_eff & {N{lat_room1}};
    bulk_req = ready & ~lat_eff & {N{bulk_room1}};
    pair_ok  = has_two & ge2 & head_two_ok &
        ((lat_eff & {N{lat_room2}}) | (~lat_eff & {N{bulk_room2}}));
    drr_req = bulk_req & drr_pos;
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic [N-1:0] lat_gnt;
  logic [N-1:0] bulk_gnt;
  logic [N-1:0] bulk_in;
  logic [N-1:0] pick;
  logic         lat_any;
  logic         bulk_any;
  logic         refill;
  logic         pick_any;
  logic         pick_two;
  logic         fire;
  logic         lat_fire;
  logic         bulk_fire;
  logic         byp_ok;

  // A new DRR round starts when no requesting bulk channel has deficit left
  assign refill  = drr_req == '0;
  assign bulk_in = refill ? bulk_req : drr_req;

  mc_sched_rr #(
      .N        (N),
      .KEEP_LAST(1'b0)
  ) u_lat_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (link.init),
      .req    (lat_req),
      .advance(lat_fire),
      .gnt    (lat_gnt),
      .any    (lat_any)
  );

  mc_sched_rr #(
      .N        (N),
      .KEEP_LAST(1'b1)
  ) u_bulk_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (link.init),
      .req    (bulk_in),
      .advance(bulk_fire),
      .gnt    (bulk_gnt),
      .any    (bulk_any)
  );

  assign pick      = lat_any ? lat_gnt : bulk_gnt;
  assign pick_any  = lat_any || bulk_any;
  assign pick_two  = (pick & pair_ok) != '0;
  assign fire      = pick_any && !byp_ok;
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
  logic bulk_wait;

  assign byp_idx = idx_t'(byp_req.chan);
  assign byp_in_range = int'(byp_req.chan) < N;
  assign byp_credit = byp_req.two ? ge2[byp_idx] : ge1[byp_idx];
  assign byp_room     = byp_req.lat ? (byp_req.two ? lat_room2 : lat_room1) :
      (byp_req.two ? bulk_room2 : bulk_room1);
  assign bulk_wait = bulk_req != '0;
  assign byp_first = byp_req.lat ? !lat_any : !(lat_any || bulk_wait);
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

  logic [N-1:0] byp_onehot;
  logic [N-1:0] bulk_taken;

  always_comb begin
    byp_onehot = '0;
    if (byp_gnt) byp_onehot[byp_idx] = 1'b1;

    for (int c = 0; c < N; c++) begin
      take_one[c] = (fire && pick[c] && !pair_ok[c]) || (byp_onehot[c] && !byp_req.two);
      take_two[c] = (fire && pick[c] && pair_ok[c]) || (byp_onehot[c] && byp_req.two);
    end
  end

  assign bulk_taken = (bulk_fire ? pick : '0) | (byp_req.lat ? '0 : byp_onehot) |
      (rel_fire ? rel_onehot : '0);
  // Records in flight do not hold off a release, or a release record would
  // restart its own channel's idle time.
  assign cred_busy = has_one | staged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) count_q[c] <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        count_q[c] <= count_q[c] - (take_two[c] && !byp_onehot[c] ? count_t'(2) :
            (take_one[c] && !byp_onehot[c] ? count_t'(1) : '0)) +
            (staged[c] ? (stage_two ? count_t'(2) : count_t'(1)) : '0);
      end
    end
  end

  // DRR: every requesting bulk channel gains its quantum at a refill, and each
  // granted record is charged as a full record with its header.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) deficit_q[c] <= '0;
    end else if (link.init) begin
      for (int c = 0; c < N; c++) deficit_q[c] <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (!has_one[c]) deficit_q[c] <= '0;
        else
          deficit_q[c] <= deficit_q[c] +
              ((bulk_fire && refill && bulk_req[c]) ? deficit_t'(quantum_q[c]) : '0) -
              ((bulk_fire && pick[c]) ?
               (pair_ok[c] ? deficit_t'(2 * RecCharge) : deficit_t'(RecCharge)) : '0);
      end
    end
  end

  // Order masks cover the txbuf read pipeline until pack raises bulk_busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < MaskDepth; d++) order_q[d] <= '0;
    end else if (link.init) begin
      for (int d = 0; d < MaskDepth; d++) order_q[d] <= '0;
    end else begin
      order_q[0] <= bulk_taken;
      for (int d = 1; d < MaskDepth; d++) order_q[d] <= order_q[d-1];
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
      lat_cred_q  <= lat_cred_q - qcred_t'(lat_used) + qcred_t'(lat_pop);
      bulk_cred_q <= bulk_cred_q - qcred_t'(bulk_used) + qcred_t'(bulk_pop);
    end
  end

  // ===========================================================================
  // Grant register
  // ===========================================================================

  mc_chan_t pick_chan;

  always_comb begin
    pick_chan = '0;
    for (int c = 0; c < N; c++) begin
      if (pick[c]) pick_chan |= mc_chan_t'(c);
    end
  end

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
        grant_chan_q   <= fire ? pick_chan : rel_chan;
        grant_two_q    <= fire && pick_two;
        grant_lat_q    <= lat_fire;
        grant_rel_q    <= rel_fire;
        grant_rel_m1_q <= rel_fire ? rel_m1 : '0;
      end
    end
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

  idx_t tbl_idx;
  logic tbl_mine;

  assign tbl_idx  = idx_t'(tbl_req.chan);
  assign tbl_mine = (tbl_req.tbl == TBL_QUANTUM) && (int'(tbl_req.chan) < N);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) quantum_q[c] <= DefQuantumBytes;
      tbl_rdata <= '0;
    end else begin
      if (tbl_mine && tbl_req.wr) quantum_q[tbl_idx] <= tbl_req.wdata;
      if (tbl_mine && tbl_req.rd) tbl_rdata <= quantum_q[tbl_idx];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic counts_ok;

  always_comb begin
    counts_ok = 1'b1;
    for (int c = 0; c < N; c++) begin
      if (take_two[c] && !byp_onehot[c] && !has_two[c]) counts_ok = 1'b0;
      if (take_one[c] && !byp_onehot[c] && !has_one[c]) counts_ok = 1'b0;
      if (staged[c] && (count_q[c] > count_t'(CFG.tx_cells - 2))) counts_ok = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));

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
      (lat_cred_q <= QueueFull) && (bulk_cred_q <= QueueFull));

  assert property (@(posedge clk) disable iff (!rst_n)
      (qcred_t'(lat_used) <= lat_cred_q) && (qcred_t'(bulk_used) <= bulk_cred_q));

  assert property (@(posedge clk) disable iff (!rst_n) lat_fire |-> (pick & order_mask) == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      byp_gnt |-> !order_mask[byp_idx] && !bulk_busy[byp_idx]);

endmodule
