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
    input  logic                         clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         init,
    input  logic                         active,
    input  logic     [      3:0]         share_shift,
    input  evt_t                         evt,
    input  tbl_req_t                     tbl_req,
    output logic     [   CW-1:0]         limit      [    N],
    output logic     [    N-1:0][CW-2:0] unused,
    output logic     [     15:0]         tbl_rdata,
    output logic                         init_apply,
    output logic     [Slots-1:0]         upd_valid,
    output mc_chan_t                     upd_chan   [Slots],
    output logic     [Slots-1:0]         upd_changed,
    output logic     [      5:0]         upd_step   [Slots]
);

  localparam int unsigned BufCells = CFG.rx_cells;
  localparam int unsigned PoolW = $clog2(BufCells + 1);
  localparam int unsigned RelW = 6;
  localparam int unsigned WindowMax = (1 << (CW - 1)) - 1;
  localparam int unsigned PoolReset = BufCells - N * int'(DefResvCells);
  localparam int unsigned BankChans = (N < 32) ? N : 32;
  localparam int unsigned Banks = N / BankChans;
  localparam int unsigned Receives = 2;
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;

  // Slot order is the order in which growth and returns are granted
  localparam int unsigned SlotRx0 = 0;
  localparam int unsigned SlotRx1 = 1;
  localparam int unsigned SlotFr0 = 2;
  localparam int unsigned SlotFr1 = 3;
  localparam int unsigned SlotRel = 4;
  localparam int unsigned SlotAdj = 5;

  typedef logic [CW-1:0] count_t;

  typedef struct packed {
    count_t limit;
    count_t unused;
    count_t room;
    count_t window;
    count_t borrow;
  } chan_regs_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  // L is the advertised limit, U the unused credit L - R, D the room T less
  // the occupied cells, T the window and B the borrowed cells. R and F are
  // not kept, because every rule and the initialization need only U and D.
  logic       [    N-1:0][  CW-1:0] limit_q;
  logic       [    N-1:0][  CW-1:0] unused_q;
  logic       [    N-1:0][  CW-1:0] room_q;
  logic       [    N-1:0][  CW-1:0] window_q;
  logic       [    N-1:0][  CW-1:0] borrow_q;
  logic       [    N-1:0][  CW-1:0] resv_q;
  logic       [    N-1:0][  CW-1:0] cap_q;
  chan_regs_t [    N-1:0]           regs_q;
  logic       [    N-1:0][2*CW-1:0] table_q;
  logic       [PoolW-1:0]           pool_q;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      regs_q[c]  = '{limit_q[c], unused_q[c], room_q[c], window_q[c], borrow_q[c]};
      table_q[c] = {resv_q[c], cap_q[c]};
    end
  end

  // ===========================================================================
  // Event register
  // ===========================================================================

  evt_t            evt_q;
  logic            init_q;
  logic     [ 3:0] shift_q;
  logic            cap_wr_q;
  logic            resv_wr_q;
  mc_chan_t        tbl_chan_q;
  logic     [15:0] tbl_wdata_q;
  logic            adj_on_q;
  mc_chan_t        adj_chan_q;
  count_t          adj_target_q;
  count_t          adj_resv_q;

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
  // and applies every event of that channel. A discard holds a receive slot
  // and is split from the true receives of the owner.
  logic     [Slots-1:0]               ev_valid;
  mc_chan_t                           ev_chan  [Slots];
  logic     [Slots-1:0]               owner;
  logic     [Slots-1:0][   Slots-1:0] hit;
  logic     [Slots-1:0][Receives-1:0] hit_recv;
  logic     [Slots-1:0][         1:0] hit_disc;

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
      for (int k = 0; k < Receives; k++) hit_recv[s][k] = hit[s][k] && !evt_q.recv_disc[k];
      hit_disc[s] = 2'(hit[s][SlotRx0] && evt_q.recv_disc[0]) +
                    2'(hit[s][SlotRx1] && evt_q.recv_disc[1]);
    end
  end

  // ===========================================================================
  // Read ahead
  // ===========================================================================

  // The registers of each slot channel are read in the event cycle and take
  // the result of the update stage when it owns the same channel, so the
  // update stage starts from flops.
  mc_chan_t                  next_chan     [Slots];
  chan_regs_t [   Slots-1:0] stored;
  chan_regs_t [   Slots-1:0] ahead;
  chan_regs_t [   Slots-1:0] ahead_q;
  chan_regs_t [   Slots-1:0] result;
  count_t     [Receives-1:0] cap_read;
  count_t     [Receives-1:0] cap_ahead_q;
  count_t                    resv_read;
  count_t                    adj_resv_next;

  always_comb begin
    next_chan[SlotRx0] = evt.recv_chan[0];
    next_chan[SlotRx1] = evt.recv_chan[1];
    next_chan[SlotFr0] = evt.free_chan[0];
    next_chan[SlotFr1] = evt.free_chan[1];
    next_chan[SlotRel] = evt.rel_chan;
    next_chan[SlotAdj] = resv_wr_q ? tbl_chan_q : adj_chan_q;
  end

  for (genvar s = 0; s < Slots; s++) begin : g_ahead
    mc_credgen_read #(
        .Entries(N),
        .Width  ($bits(chan_regs_t))
    ) u_read_regs (
        .entries(regs_q),
        .index  (next_chan[s][ChanIdxW-1:0]),
        .data   (stored[s])
    );

    logic       [Slots-1:0] match;
    chan_regs_t             kept;
    chan_regs_t             forwarded;

    // An initialization restarts L and U of every channel at D. At most one
    // owner matches, so the forward is an AND-OR and not a priority chain.
    always_comb begin
      kept = stored[s];
      if (init_q) begin
        kept.limit  = stored[s].room;
        kept.unused = stored[s].room;
      end

      for (int j = 0; j < Slots; j++) match[j] = owner[j] && ev_chan[j] == next_chan[s];

      forwarded = (match == '0) ? kept : '0;
      for (int j = 0; j < Slots; j++) forwarded |= match[j] ? result[j] : '0;
    end

    assign ahead[s] = forwarded;
  end

  for (genvar k = 0; k < Receives; k++) begin : g_cap_ahead
    count_t cap_stored;

    mc_credgen_read #(
        .Entries(N),
        .Width  (CW)
    ) u_read_cap (
        .entries(cap_q),
        .index  (evt.recv_chan[k][ChanIdxW-1:0]),
        .data   (cap_stored)
    );

    assign cap_read[k] = (cap_wr_q && tbl_chan_q == evt.recv_chan[k]) ? tbl_wdata_q[CW-1:0] :
                         cap_stored;
  end

  mc_credgen_read #(
      .Entries(N),
      .Width  (CW)
  ) u_read_resv (
      .entries(resv_q),
      .index  (tbl_chan_q[ChanIdxW-1:0]),
      .data   (resv_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q     <= '0;
      cap_ahead_q <= '0;
    end else begin
      ahead_q     <= ahead;
      cap_ahead_q <= cap_read;
    end
  end

  // ===========================================================================
  // Cycle-wide terms
  // ===========================================================================

  logic [PoolW-1:0] share;
  logic             pool_ok0;
  logic             pool_ok1;
  logic             adj_pool_ok;
  logic [      1:0] recv_kept;
  logic [      1:0] recv_count;

  // Only true receives can grow, so a discard takes no share of the pool
  always_comb begin
    recv_kept   = evt_q.recv_valid & ~evt_q.recv_disc;
    share       = pool_q >> shift_q;
    recv_count  = 2'(recv_kept[0]) + 2'(recv_kept[1]);
    pool_ok0    = pool_q >= PoolW'(1);
    pool_ok1    = pool_q >= (recv_kept[0] ? PoolW'(2) : PoolW'(1));
    adj_pool_ok = pool_q >= PoolW'(recv_count) + PoolW'(1);
  end

  // ===========================================================================
  // Update stage
  // ===========================================================================

  logic [Slots-1:0]           rule_add;
  logic [Slots-1:0]           rule_down;
  logic [Slots-1:0]           rule_stop;
  logic [Slots-1:0][     1:0] rule_grown;
  logic [Slots-1:0][     1:0] rule_returned;
  logic [Slots-1:0][RelW-1:0] rule_fall;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    count_t     cap;
    chan_regs_t rule_result;
    chan_regs_t slot_result;

    // Only the two receive slots can own a receive
    if (s < Receives) begin : g_cap
      assign cap = cap_ahead_q[s];
    end else begin : g_no_cap
      assign cap = '0;
    end

    mc_credgen_rule #(
        .CFG(CFG)
    ) u_rule (
        .limit      (ahead_q[s].limit),
        .unused     (ahead_q[s].unused),
        .room       (ahead_q[s].room),
        .window     (ahead_q[s].window),
        .borrow     (ahead_q[s].borrow),
        .cap        (cap),
        .resv       (adj_resv_q),
        .share      (share),
        .pool_ok0   (pool_ok0),
        .pool_ok1   (pool_ok1),
        .adj_pool_ok(adj_pool_ok),
        .adj_target (adj_target_q),
        .rx0        (hit_recv[s][SlotRx0]),
        .rx1        (hit_recv[s][SlotRx1]),
        .disc       (hit_disc[s]),
        .fr0        (hit[s][SlotFr0]),
        .fr1        (hit[s][SlotFr1]),
        .rel        (hit[s][SlotRel]),
        .rel_count  (evt_q.rel_count),
        .adj        (hit[s][SlotAdj]),
        .limit_next (rule_result.limit),
        .unused_next(rule_result.unused),
        .room_next  (rule_result.room),
        .window_next(rule_result.window),
        .borrow_next(rule_result.borrow),
        .grown      (rule_grown[s]),
        .returned   (rule_returned[s]),
        .fall       (rule_fall[s]),
        .add        (rule_add[s]),
        .down       (rule_down[s]),
        .stop       (rule_stop[s]),
        .changed    (upd_changed[s]),
        .step       (upd_step[s])
    );

    // Initialization keeps T and the occupied cells, so L and U restart at D
    always_comb begin
      slot_result = rule_result;
      if (init_q) begin
        slot_result.limit  = rule_result.room;
        slot_result.unused = rule_result.room;
      end
    end

    assign result[s]   = slot_result;
    assign upd_chan[s] = ev_chan[s];
  end

  assign upd_valid = owner;

  // ===========================================================================
  // Unused credit
  // ===========================================================================

  // U leaves straight from its registers, two cycles after its events are on
  // evt. The receive buffer takes off what it has received and released since.
  always_comb for (int c = 0; c < N; c++) unused[c] = unused_q[c][CW-2:0];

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
  // Reservation change and table writes
  // ===========================================================================

  // adj_resv_q always holds the reservation of adj_chan_q, because only the
  // reservation step writes that table.
  logic   [Slots-1:0] adj_stop;
  logic               adj_add;
  logic               adj_down;
  count_t             resv_target;

  always_comb begin
    adj_stop      = rule_stop;
    adj_add       = |rule_add;
    adj_down      = |rule_down;
    adj_resv_next = adj_resv_q + count_t'(adj_add) - count_t'(adj_down);
    resv_target   = (tbl_wdata_q > 16'(WindowMax)) ? count_t'(WindowMax) : tbl_wdata_q[CW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q       <= PoolW'(PoolReset);
      adj_on_q     <= 1'b0;
      adj_chan_q   <= '0;
      adj_target_q <= '0;
      adj_resv_q   <= count_t'(DefResvCells);
    end else begin
      pool_q <= pool_d;
      if (resv_wr_q) begin
        adj_on_q     <= 1'b1;
        adj_chan_q   <= tbl_chan_q;
        adj_target_q <= resv_target;
        adj_resv_q   <= (adj_on_q && adj_chan_q == tbl_chan_q) ? adj_resv_next : resv_read;
      end else begin
        if (|adj_stop) adj_on_q <= 1'b0;
        if (adj_on_q) adj_resv_q <= adj_resv_next;
      end
    end
  end

  // ===========================================================================
  // Write selects
  // ===========================================================================

  logic     [Slots-1:0][N-1:0] slot_sel;
  logic     [      1:0][N-1:0] table_we;
  logic     [    N-1:0]        resv_we;
  logic     [    N-1:0]        cap_we;
  mc_chan_t [Slots-1:0]        slot_index;

  always_comb begin
    for (int s = 0; s < Slots; s++) slot_index[s] = ev_chan[s];
  end

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(Slots)
  ) u_slot_sel (
      .valid(owner),
      .index(slot_index),
      .hit  (slot_sel)
  );

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(2)
  ) u_table_we (
      .valid({cap_wr_q, adj_on_q}),
      .index({tbl_chan_q, adj_chan_q}),
      .hit  (table_we)
  );

  assign resv_we = table_we[0];
  assign cap_we  = table_we[1];

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    localparam int unsigned Base = b * BankChans;

    logic [Slots-1:0][BankChans-1:0] bank_sel;

    always_comb begin
      for (int s = 0; s < Slots; s++) bank_sel[s] = slot_sel[s][Base+:BankChans];
    end

    mc_credgen_bank #(
        .CFG  (CFG),
        .Chans(BankChans)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init      (init_q),
        .slot_sel  (bank_sel),
        .slot_regs (result),
        .resv_we   (resv_we[Base+:BankChans]),
        .resv_wdata(adj_resv_next),
        .cap_we    (cap_we[Base+:BankChans]),
        .cap_wdata (tbl_wdata_q[CW-1:0]),
        .limit     (limit_q[Base+:BankChans]),
        .unused    (unused_q[Base+:BankChans]),
        .room      (room_q[Base+:BankChans]),
        .window    (window_q[Base+:BankChans]),
        .borrow    (borrow_q[Base+:BankChans]),
        .resv      (resv_q[Base+:BankChans]),
        .cap       (cap_q[Base+:BankChans])
    );
  end

  always_comb for (int c = 0; c < N; c++) limit[c] = limit_q[c];

  // ===========================================================================
  // Table read
  // ===========================================================================

  // Reads see the table write and the reservation step still in the update
  // stage, so a read returns every change of the cycles before it.
  count_t        tbl_resv;
  count_t        tbl_cap;
  logic   [15:0] rdata_q;

  mc_credgen_read #(
      .Entries(N),
      .Width  (2 * CW)
  ) u_read_table (
      .entries(table_q),
      .index  (tbl_req.chan[ChanIdxW-1:0]),
      .data   ({tbl_resv, tbl_cap})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (tbl_req.rd) begin
      case (tbl_req.tbl)
        TBL_RESV: begin
          if (adj_on_q && adj_chan_q == tbl_req.chan) rdata_q <= 16'(adj_resv_next);
          else rdata_q <= 16'(tbl_resv);
        end
        TBL_CAP: begin
          if (cap_wr_q && tbl_chan_q == tbl_req.chan) rdata_q <= 16'(tbl_wdata_q[CW-1:0]);
          else rdata_q <= 16'(tbl_cap);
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

  a_adj_resv_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) adj_resv_q == resv_q[adj_chan_q]);

  for (genvar s = 0; s < Slots; s++) begin : g_ahead_check
    a_ahead_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner[s] |-> ahead_q[s] == regs_q[ev_chan[s]]);
  end

  for (genvar c = 0; c < N; c++) begin : g_check
    a_limit_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) unused_q[c] <= room_q[c]);

    a_room_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) room_q[c] <= window_q[c]);

    a_borrow_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) borrow_q[c] <= window_q[c]);

    a_window_below_half :
    assert property (@(posedge clk) disable iff (!rst_n) window_q[c] <= count_t'(WindowMax));

  end
`endif

endmodule
