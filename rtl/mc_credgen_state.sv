// =============================================================================
// mc_credgen_state.sv : per-channel credit registers and update stage
// =============================================================================

module mc_credgen_state
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG       = CFG_A,
    parameter  type         evt_t     = mc_rx_evt_t,
    parameter  type         tbl_req_t = mc_tbl_req_t,
    localparam int unsigned N         = CFG.channels,
    localparam int unsigned CW        = CFG.cred_bits,
    localparam int unsigned Slots     = 6
) (
    input  logic                 clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 init,
    input  logic                 active,
    input  logic     [      3:0] share_shift,
    input  evt_t                 evt,
    input  tbl_req_t             tbl_req,
    output logic     [   CW-1:0] limit      [    N],
    output logic     [    N-1:0] avail_ge1,
    output logic     [    N-1:0] avail_ge2,
    output logic     [     15:0] tbl_rdata,
    output logic                 init_apply,
    output logic     [Slots-1:0] upd_valid,
    output mc_chan_t             upd_chan   [Slots],
    output logic     [Slots-1:0] upd_changed
);

  localparam int unsigned BufCells = CFG.rx_cells;
  localparam int unsigned PoolW = $clog2(BufCells + 1);
  localparam int unsigned RelW = 6;
  localparam int unsigned WideW = CW + 1;
  localparam int unsigned WindowMax = (1 << (CW - 1)) - 1;
  localparam int unsigned PoolReset = BufCells - N * int'(DefResvCells);
  localparam int unsigned Early = 3;

  // Slot order is the order in which growth and returns are granted
  localparam int unsigned SlotRx0 = 0;
  localparam int unsigned SlotRx1 = 1;
  localparam int unsigned SlotFr0 = 2;
  localparam int unsigned SlotFr1 = 3;
  localparam int unsigned SlotRel = 4;
  localparam int unsigned SlotAdj = 5;

  typedef logic [CW-1:0] count_t;
  typedef logic signed [WideW:0] signed_t;

  function automatic logic [1:0] at_least(count_t value);
    return {!value[CW-1] && (value[CW-2:1] != '0), !value[CW-1] && (value != '0)};
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  // L is the advertised limit, U the unused credit L - R, D the room T less
  // the occupied cells, T the window and B the borrowed cells. R and F are
  // not kept, because every rule and the initialization need only U and D.
  count_t               limit_q      [N];
  count_t               unused_q     [N];
  count_t               room_q       [N];
  count_t               window_q     [N];
  count_t               borrow_q     [N];
  count_t               resv_q       [N];
  count_t               cap_q        [N];
  logic     [PoolW-1:0] pool_q;

  // ===========================================================================
  // Event register
  // ===========================================================================

  evt_t                 evt_q;
  logic                 init_q;
  logic     [      3:0] shift_q;
  logic                 cap_wr_q;
  logic                 resv_wr_q;
  mc_chan_t             tbl_chan_q;
  logic     [     15:0] tbl_wdata_q;
  logic                 adj_on_q;
  mc_chan_t             adj_chan_q;
  count_t               adj_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q       <= '0;
      init_q      <= 1'b0;
      shift_q     <= '0;
      cap_wr_q    <= 1'b0;
      resv_wr_q   <= 1'b0;
      tbl_chan_q  <= '0;
      tbl_wdata_q <= '0;
    end else begin
      evt_q       <= evt;
      init_q      <= init;
      shift_q     <= share_shift;
      cap_wr_q    <= tbl_req.wr && tbl_req.tbl == TBL_CAP;
      resv_wr_q   <= tbl_req.wr && tbl_req.tbl == TBL_RESV && !active;
      tbl_chan_q  <= tbl_req.chan;
      tbl_wdata_q <= tbl_req.wdata;
    end
  end

  assign init_apply = init_q;

  // ===========================================================================
  // Slot owners
  // ===========================================================================

  // Each slot stands for one event. The first slot naming a channel owns it
  // and applies every event of that channel.
  logic     [Slots-1:0]            ev_valid;
  mc_chan_t                        ev_chan  [Slots];
  logic     [Slots-1:0]            owner;
  logic     [Slots-1:0][Slots-1:0] hit;

  always_comb begin
    ev_valid = {
      adj_on_q,
      evt_q.rel_valid,
      evt_q.free_valid[1],
      evt_q.free_valid[0],
      evt_q.recv_valid[1],
      evt_q.recv_valid[0]
    };
    ev_chan[SlotRx0] = evt_q.recv_chan[0];
    ev_chan[SlotRx1] = evt_q.recv_chan[1];
    ev_chan[SlotFr0] = evt_q.free_chan[0];
    ev_chan[SlotFr1] = evt_q.free_chan[1];
    ev_chan[SlotRel] = evt_q.rel_chan;
    ev_chan[SlotAdj] = adj_chan_q;

    for (int s = 0; s < Slots; s++) begin
      owner[s] = ev_valid[s];
      for (int j = 0; j < s; j++) if (ev_valid[j] && ev_chan[j] == ev_chan[s]) owner[s] = 1'b0;
      for (int j = 0; j < Slots; j++)
      hit[s][j] = owner[s] && ev_valid[j] && ev_chan[j] == ev_chan[s];
    end
  end

  // ===========================================================================
  // Cycle-wide terms
  // ===========================================================================

  logic [PoolW-1:0] share;
  logic             pool_ok0;
  logic             pool_ok1;
  logic             adj_pool_ok;
  logic [      1:0] recv_count;

  always_comb begin
    share       = pool_q >> shift_q;
    recv_count  = 2'(evt_q.recv_valid[0]) + 2'(evt_q.recv_valid[1]);
    pool_ok0    = pool_q >= PoolW'(1);
    pool_ok1    = pool_q >= (evt_q.recv_valid[0] ? PoolW'(2) : PoolW'(1));
    adj_pool_ok = pool_q >= PoolW'(recv_count) + PoolW'(1);
  end

  // ===========================================================================
  // Update stage
  // ===========================================================================

  count_t                       rd_unused     [Slots];
  count_t                       new_limit     [Slots];
  count_t                       new_unused    [Slots];
  count_t                       new_room      [Slots];
  count_t                       new_window    [Slots];
  count_t                       new_borrow    [Slots];
  logic   [Slots-1:0]           rule_add;
  logic   [Slots-1:0]           rule_down;
  logic   [Slots-1:0]           rule_stop;
  logic   [Slots-1:0][     1:0] rule_grown;
  logic   [Slots-1:0][     1:0] rule_returned;
  logic   [Slots-1:0][RelW-1:0] rule_fall;
  logic   [Slots-1:0][     1:0] new_avail;
  count_t                       adj_resv;

  assign adj_resv = resv_q[adj_chan_q];

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    mc_chan_t chan;
    count_t   cap;

    assign chan = ev_chan[s];

    // Only the two receive slots can own a receive
    if (s <= SlotRx1) begin : g_cap
      assign cap = cap_q[chan];
    end else begin : g_no_cap
      assign cap = '0;
    end

    assign rd_unused[s] = unused_q[chan];

    mc_credgen_rule #(
        .CFG(CFG)
    ) u_rule (
        .limit      (limit_q[chan]),
        .unused     (unused_q[chan]),
        .room       (room_q[chan]),
        .window     (window_q[chan]),
        .borrow     (borrow_q[chan]),
        .cap        (cap),
        .resv       (adj_resv),
        .share      (share),
        .pool_ok0   (pool_ok0),
        .pool_ok1   (pool_ok1),
        .adj_pool_ok(adj_pool_ok),
        .adj_target (adj_target_q),
        .rx0        (hit[s][SlotRx0]),
        .rx1        (hit[s][SlotRx1]),
        .fr0        (hit[s][SlotFr0]),
        .fr1        (hit[s][SlotFr1]),
        .rel        (hit[s][SlotRel]),
        .rel_count  (evt_q.rel_count),
        .adj        (hit[s][SlotAdj]),
        .limit_next (new_limit[s]),
        .unused_next(new_unused[s]),
        .room_next  (new_room[s]),
        .window_next(new_window[s]),
        .borrow_next(new_borrow[s]),
        .grown      (rule_grown[s]),
        .returned   (rule_returned[s]),
        .fall       (rule_fall[s]),
        .add        (rule_add[s]),
        .down       (rule_down[s]),
        .stop       (rule_stop[s]),
        .changed    (upd_changed[s])
    );

    assign new_avail[s] = at_least(new_unused[s]);
    assign upd_chan[s]  = chan;
  end

  assign upd_valid = owner;

  // ===========================================================================
  // Early avail
  // ===========================================================================

  // Receives and releases lower the unused credit of the avail bitmaps at the
  // next edge, ahead of the update stage, so that the receive buffer never
  // sees credit that its records have already used. Increases reach the
  // bitmaps a cycle later. No record can depend on them that early, because
  // they first have to travel to the peer in a header.
  logic     [Early-1:0]           early_valid;
  mc_chan_t                       early_chan  [Early];
  logic     [Early-1:0][RelW+1:0] early_dec;
  logic     [Slots-1:0][RelW+1:0] slot_dec;
  logic     [Early-1:0][     1:0] early_avail;

  always_comb begin
    logic same01;
    logic same0r;
    logic same1r;

    for (int s = 0; s < Slots; s++) begin
      slot_dec[s] = (RelW + 2)'(hit[s][SlotRx0]) + (RelW + 2)'(hit[s][SlotRx1]) +
                    (hit[s][SlotRel] ? (RelW + 2)'(evt_q.rel_count) : '0);
    end

    same01 = evt.recv_valid[0] && evt.recv_chan[0] == evt.recv_chan[1];
    same0r = evt.recv_valid[0] && evt.recv_chan[0] == evt.rel_chan;
    same1r = evt.recv_valid[1] && evt.recv_chan[1] == evt.rel_chan;

    early_chan[0] = evt.recv_chan[0];
    early_chan[1] = evt.recv_chan[1];
    early_chan[2] = evt.rel_chan;
    early_valid[0] = evt.recv_valid[0];
    early_valid[1] = evt.recv_valid[1] && !same01;
    early_valid[2] = evt.rel_valid && !same0r && !same1r;
    early_dec[0]   = (RelW + 2)'(1) + (RelW + 2)'(evt.recv_valid[1] && same01) +
                     ((evt.rel_valid && same0r) ? (RelW + 2)'(evt.rel_count) : '0);
    early_dec[1] = (RelW + 2)'(1) + ((evt.rel_valid && same1r) ? (RelW + 2)'(evt.rel_count) : '0);
    early_dec[2] = (RelW + 2)'(evt.rel_count);

    for (int e = 0; e < Early; e++) begin
      signed_t base;
      signed_t left;
      base = signed_t'(unused_q[early_chan[e]]);
      for (int s = 0; s < Slots; s++) begin
        if (owner[s] && ev_chan[s] == early_chan[e]) begin
          base = signed_t'(rd_unused[s]) - signed_t'(slot_dec[s]);
        end
      end
      left = base - signed_t'(early_dec[e]);
      early_avail[e] = init_q ? 2'b00 : {left > signed_t'(1), left > signed_t'(0)};
    end
  end

  // ===========================================================================
  // Pool
  // ===========================================================================

  logic [PoolW-1:0] pool_d;

  always_comb begin
    pool_d = pool_q;
    for (int s = 0; s < Slots; s++) begin
      pool_d = pool_d - PoolW'(rule_grown[s]) - PoolW'(rule_add[s]) +
               PoolW'(rule_returned[s]) + PoolW'(rule_fall[s]);
    end
  end

  // ===========================================================================
  // Write back by channel
  // ===========================================================================

  for (genvar c = 0; c < N; c++) begin : g_chan
    logic   [Slots-1:0] sel;
    logic   [Early-1:0] early_sel;
    count_t             limit_w;
    count_t             unused_w;
    count_t             room_w;
    count_t             window_w;
    count_t             borrow_w;
    logic   [      1:0] avail_w;
    logic   [      1:0] early_w;

    always_comb begin
      for (int s = 0; s < Slots; s++) sel[s] = owner[s] && ev_chan[s] == mc_chan_t'(c);
      for (int e = 0; e < Early; e++)
      early_sel[e] = early_valid[e] && early_chan[e] == mc_chan_t'(c);

      limit_w  = '0;
      unused_w = '0;
      room_w   = '0;
      window_w = '0;
      borrow_w = '0;
      avail_w  = '0;
      early_w  = '0;
      for (int s = 0; s < Slots; s++) begin
        limit_w |= sel[s] ? new_limit[s] : '0;
        unused_w |= sel[s] ? new_unused[s] : '0;
        room_w |= sel[s] ? new_room[s] : '0;
        window_w |= sel[s] ? new_window[s] : '0;
        borrow_w |= sel[s] ? new_borrow[s] : '0;
        avail_w |= sel[s] ? new_avail[s] : '0;
      end
      for (int e = 0; e < Early; e++) early_w |= early_sel[e] ? early_avail[e] : '0;
      if (sel == '0) room_w = room_q[c];
    end

    // Initialization keeps T and the occupied cells, so L and U restart at D
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_q[c]   <= count_t'(DefResvCells);
        unused_q[c]  <= count_t'(DefResvCells);
        room_q[c]    <= count_t'(DefResvCells);
        window_q[c]  <= count_t'(DefResvCells);
        borrow_q[c]  <= '0;
        avail_ge1[c] <= DefResvCells >= 16'd1;
        avail_ge2[c] <= DefResvCells >= 16'd2;
      end else begin
        if (init_q) begin
          limit_q[c]  <= room_w;
          unused_q[c] <= room_w;
        end else if (sel != '0) begin
          limit_q[c]  <= limit_w;
          unused_q[c] <= unused_w;
        end
        if (sel != '0) begin
          room_q[c]   <= room_w;
          window_q[c] <= window_w;
          borrow_q[c] <= borrow_w;
        end

        if (early_sel != '0) {avail_ge2[c], avail_ge1[c]} <= early_w;
        else if (init_q) {avail_ge2[c], avail_ge1[c]} <= at_least(room_w);
        else if (sel != '0) {avail_ge2[c], avail_ge1[c]} <= avail_w;
      end
    end
  end

  always_comb for (int c = 0; c < N; c++) limit[c] = limit_q[c];

  // ===========================================================================
  // Pool, tables and reservation change
  // ===========================================================================

  logic   [Slots-1:0] adj_stop;
  logic               adj_add;
  logic               adj_down;
  count_t             adj_resv_next;
  count_t             resv_target;

  always_comb begin
    adj_stop      = rule_stop;
    adj_add       = |rule_add;
    adj_down      = |rule_down;
    adj_resv_next = adj_resv + count_t'(adj_add) - count_t'(adj_down);
    resv_target   = (tbl_wdata_q > 16'(WindowMax)) ? count_t'(WindowMax) : tbl_wdata_q[CW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q       <= PoolW'(PoolReset);
      adj_on_q     <= 1'b0;
      adj_chan_q   <= '0;
      adj_target_q <= '0;
      for (int c = 0; c < N; c++) begin
        resv_q[c] <= count_t'(DefResvCells);
        cap_q[c]  <= count_t'(DefCapCells);
      end
    end else begin
      pool_q <= pool_d;
      if (adj_on_q) resv_q[adj_chan_q] <= adj_resv_next;
      if (cap_wr_q) cap_q[tbl_chan_q] <= tbl_wdata_q[CW-1:0];

      if (resv_wr_q) begin
        adj_on_q     <= 1'b1;
        adj_chan_q   <= tbl_chan_q;
        adj_target_q <= resv_target;
      end else if (|adj_stop) begin
        adj_on_q <= 1'b0;
      end
    end
  end

  // Reads see the table write and the reservation step still in the update
  // stage, so a read returns every change of the cycles before it.
  logic [15:0] rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (tbl_req.rd) begin
      case (tbl_req.tbl)
        TBL_RESV: begin
          if (adj_on_q && adj_chan_q == tbl_req.chan) rdata_q <= 16'(adj_resv_next);
          else rdata_q <= 16'(resv_q[tbl_req.chan]);
        end
        TBL_CAP: begin
          if (cap_wr_q && tbl_chan_q == tbl_req.chan) rdata_q <= 16'(tbl_wdata_q[CW-1:0]);
          else rdata_q <= 16'(cap_q[tbl_req.chan]);
        end
        default: rdata_q <= '0;
      endcase
    end
  end

  assign tbl_rdata = rdata_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned window_sum;

  always_comb begin
    window_sum = 0;
    for (int c = 0; c < N; c++) window_sum += int'(window_q[c]);
  end

  a_windows_fit_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) window_sum <= BufCells);

  a_pool_matches_windows :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pool_q) == int'(BufCells) - int'(window_sum));

  for (genvar s = 1; s < Slots; s++) begin : g_owner_check
    for (genvar j = 0; j < s; j++) begin : g_pair
      a_one_owner_per_channel :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(owner[s] && owner[j] && ev_chan[s] == ev_chan[j]));
    end
  end

  a_adj_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rule_add | rule_down | rule_stop));

  for (genvar c = 0; c < N; c++) begin : g_check
    a_limit_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) unused_q[c] <= room_q[c]);

    a_room_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) room_q[c] <= window_q[c]);

    a_borrow_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) borrow_q[c] <= window_q[c]);

    a_window_below_half :
    assert property (@(posedge clk) disable iff (!rst_n) window_q[c] <= count_t'(WindowMax));

    // The bitmaps never show credit beyond what the events in flight leave
    logic [RelW+1:0] flight_dec;

    always_comb begin
      flight_dec = '0;
      for (int s = 0; s < Slots; s++) flight_dec |= g_chan[c].sel[s] ? slot_dec[s] : '0;
    end

    a_avail_within_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!avail_ge1[c] || WideW'(unused_q[c]) > WideW'(flight_dec)) &&
      (!avail_ge2[c] || WideW'(unused_q[c]) > WideW'(flight_dec) + 1'b1));
  end
`endif

endmodule
