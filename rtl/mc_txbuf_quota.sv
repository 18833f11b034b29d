// =============================================================================
// mc_txbuf_quota.sv : staging quota table and channel ready
// =============================================================================

module mc_txbuf_quota
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type tbl_req_t = mc_tbl_req_t,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned CountW = $clog2(CFG.tx_cells + 1),
    localparam int unsigned Held = 3,
    localparam int unsigned Carried = Held - 1,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input tbl_req_t tbl_req,
    output logic [15:0] tbl_rdata,
    input logic [N-1:0][CountW-1:0] count,
    input logic [CountW-1:0] shared_used,
    input logic [3:0] share_shift,
    input logic [Held-1:0] held_valid,
    input mc_chan_t [Held-1:0] held_chan,
    input logic [Held-1:0][1:0] held_cells,
    // Count and quota of the channel of each beat in the input and skid
    // registers, carried with the beat. Index 0 is the beat being placed and
    // index 2 (valid, channel and cells only) the beat at the port.
    input logic [Carried-1:0][CountW-1:0] held_count,
    input logic [Carried-1:0][15:0] held_quota,
    output logic [15:0] port_quota,
    input logic [1:0] place_need,
    output logic place_ok,
    // Count changes of this cycle. The grant gives its channel's count after
    // the grant alone. The append gives its channel's count before this cycle,
    // the cells the grant takes from it in the same cycle and the cells added,
    // so that its count after both is the grant's when they name one channel.
    // The cells added settle last.
    input logic grant_ev,
    input logic [ChanIdxW-1:0] grant_chan,
    input logic [CountW-1:0] grant_count,
    input logic append_ev,
    input logic [CountW-1:0] append_base,
    input logic [1:0] append_sub,
    input logic [1:0] append_add,
    input logic [N-1:0] grant_hot,  // grant_ev at grant_chan
    input logic [N-1:0] append_hot,  // append_ev at the placed beat's channel
    input logic [N-1:0] credit_two,  // transmit credit covers a full beat
    output logic [N-1:0] tx_chan_ready
);

  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned Shared = CFG.tx_cells - N * Resv;
  localparam int unsigned QuotaW = 16;
  localparam int unsigned WideW = QuotaW + 2;
  localparam int unsigned Spare = 2;  // cells of a beat at the port
  localparam int unsigned Margin = 2;  // cells of one beat not yet counted
  localparam int unsigned Steps = 2 * Spare + Margin + 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;
  typedef logic [ChanIdxW-1:0] idx_t;

  // Shared cells charged to a channel holding the given count
  function automatic wide_t over_resv(wide_t cells);
    return (cells > WideW'(Resv)) ? cells - WideW'(Resv) : '0;
  endfunction

  // The share rule for a full beat: the beat stays within the reservation, or
  // the shared use after it and one more full beat is at most the share
  function automatic logic share_fit(count_t used, wide_t share);
    return (WideW'(used) + WideW'(Spare) <= WideW'(Resv)) ||
        (over_resv(WideW'(used) + WideW'(2 * Spare)) <= share);
  endfunction

  // The quota rule alone for a full beat: max(0, plus + 2 - Resv) <= quota,
  // where plus is the count plus two
  function automatic logic quota_room(wide_t plus, logic [QuotaW-1:0] quota);
    return plus <= WideW'(quota) + WideW'(Resv);
  endfunction

  // fits() for a full beat and one more unseen beat against the shared space
  // left after the beat at the port, given as compares of the space before it
  function automatic logic fits_after(count_t used, logic [QuotaW-1:0] quota,
                                      logic [Steps-1:0] free_from, logic [1:0] charge);
    wide_t over_now;
    wide_t over_new;
    wide_t grow;
    over_now = over_resv(WideW'(used));
    over_new = over_resv(WideW'(used) + WideW'(2));
    grow = over_new - over_now;
    return (over_new <= WideW'(quota)) && free_from[32'(grow)+32'(charge)+Margin];
  endfunction

  // ===========================================================================
  // Quota table
  // ===========================================================================

  logic [QuotaW-1:0] quota     [N];
  logic              tbl_write;
  idx_t              tbl_idx;
  logic [     N-1:0] tbl_hot;

  assign tbl_write = tbl_req.wr && tbl_req.tbl == TBL_QUOTA;
  assign tbl_idx   = idx_t'(tbl_req.chan);

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N)
  ) u_table_hot (
      .valid(tbl_write),
      .index(tbl_idx),
      .hit  (tbl_hot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) quota[c] <= DefQuotaCells;
      tbl_rdata <= '0;
    end else begin
      if (tbl_req.rd && tbl_req.tbl == TBL_QUOTA) tbl_rdata <= quota[tbl_idx];
      for (int c = 0; c < N; c++) if (tbl_hot[c]) quota[c] <= tbl_req.wdata;
    end
  end

  // ===========================================================================
  // Placement check
  // ===========================================================================

  // A beat may pass the quota by its own cells, so that a beat presented in
  // the cycle after its ready bit fell never waits for quota. Its shared
  // increase must fit the shared space exactly, so that no beat takes a cell
  // reserved for another channel. The increase is formed from registers and
  // picks among compares of the registered shared use.
  logic [    1:0] place_grow;
  logic [Spare:0] place_room;

  assign place_grow = 2'(over_resv(
      WideW'(held_count[0]) + WideW'(place_need)
  ) - over_resv(
      WideW'(held_count[0])
  ));

  for (genvar k = 0; k <= Spare; k++) begin : g_place_room
    assign place_room[k] = WideW'(shared_used) + WideW'(k) <= WideW'(Shared);
  end

  assign place_ok = over_resv(
      WideW'(held_count[0]) + WideW'(place_need)
  ) <= WideW'(held_quota[0]) + WideW'(Spare) && place_room[place_grow];
  assign port_quota = quota[idx_t'(held_chan[2])];

  // ===========================================================================
  // Share
  // ===========================================================================

  // The share is the free shared space at the start of the cycle, shifted
  // right by the register value
  typedef logic signed [WideW:0] margin_t;

  logic    [3:0] shift_q;
  wide_t         buffer_free;
  wide_t         share;
  margin_t       share_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift_q <= DefTxShareShift;
    else shift_q <= share_shift;
  end

  assign buffer_free = (WideW'(shared_used) >= WideW'(Shared)) ? '0 :
      WideW'(Shared) - WideW'(shared_used);
  assign share = buffer_free >> shift_q;
  assign share_top = margin_t'(share) + margin_t'(Resv) - margin_t'(2 * Spare);

  // ===========================================================================
  // Quota room per channel
  // ===========================================================================

  // room[c][k] tells that channel c, holding k cells more than it does, takes
  // a full beat under its quota. The extra cells stand for the beat at the
  // port. The bits change only with the channel's count or quota, so they are
  // computed for the channels named by the events of the cycle and written
  // back by channel, instead of once per channel in every cycle.
  localparam int unsigned Deltas = 5 + Spare;

  logic [Spare:0] room[N];
  logic [2:0] append_delta;  // count after, less the count before, plus two
  logic [Deltas-1:0] append_room;  // by append_delta plus the extra cells
  logic [Deltas-1:0] append_room_new;  // the same under the quota being written
  logic [Spare:0] room_by_add[3];  // by the cells added
  logic [Spare:0] room_new_by_add[3];
  logic [Spare:0] grant_room;
  logic [Spare:0] append_room_sel;
  logic [Spare:0] tbl_room;

  // The cells added settle late, so the room bits are selected for each
  // number of cells added and the append only picks among them
  assign append_delta = 3'd2 - 3'(append_sub);

  always_comb begin
    for (int d = 0; d < Deltas; d++) begin
      append_room[d] = quota_room(WideW'(append_base) + WideW'(d), held_quota[0]);
      append_room_new[d] = quota_room(WideW'(append_base) + WideW'(d), tbl_req.wdata);
    end
    for (int a = 0; a < 3; a++) begin
      for (int k = 0; k <= Spare; k++) begin
        room_by_add[a][k] = append_room[32'(append_delta)+a+k];
        room_new_by_add[a][k] = append_room_new[32'(append_delta)+a+k];
      end
    end
  end

  // The granted channel's quota is read through grant_hot, so that the
  // grant's channel index drives no 256-way read
  logic [QuotaW-1:0] grant_quota;

  always_comb begin
    grant_quota = '0;
    for (int c = 0; c < N; c++) grant_quota = grant_quota | (quota[c] & {QuotaW{grant_hot[c]}});
  end

  // A table write takes the count its channel has after this cycle's events
  always_comb begin
    for (int k = 0; k <= Spare; k++) begin
      grant_room[k] = quota_room(WideW'(grant_count) + WideW'(2 + k), grant_quota);
      append_room_sel[k] = room_by_add[32'(append_add)][k];
      if (append_ev && idx_t'(held_chan[0]) == tbl_idx)
        tbl_room[k] = room_new_by_add[32'(append_add)][k];
      else if (grant_ev && grant_chan == tbl_idx)
        tbl_room[k] = quota_room(WideW'(grant_count) + WideW'(2 + k), tbl_req.wdata);
      else tbl_room[k] = quota_room(WideW'(count[tbl_idx]) + WideW'(2 + k), tbl_req.wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        for (int k = 0; k <= Spare; k++) room[c][k] <= quota_room(WideW'(2 + k), DefQuotaCells);
      end
    end else begin
      for (int c = 0; c < N; c++) begin
        if (tbl_hot[c]) room[c] <= tbl_room;
        else if (append_hot[c]) room[c] <= append_room_sel;
        else if (grant_hot[c]) room[c] <= grant_room;
      end
    end
  end

  // ===========================================================================
  // Channel ready
  // ===========================================================================

  // Beats held in the input stage, and the beat accepted in this cycle, are
  // charged to their channels before they are placed. A beat sent while its
  // ready bit is high then always passes the placement check.
  count_t held_base[Carried];
  wide_t held_extra;
  wide_t charged_used;
  wide_t charged_free;

  always_comb begin
    held_extra = '0;
    for (int k = 0; k < Carried; k++) begin
      held_base[k] = held_count[k];
      for (int j = 0; j < k; j++) begin
        if (held_valid[j] && held_chan[j] == held_chan[k])
          held_base[k] = held_base[k] + count_t'(held_cells[j]);
      end
      if (held_valid[k]) begin
        held_extra = held_extra + over_resv(WideW'(held_base[k]) + WideW'(held_cells[k])) -
            over_resv(WideW'(held_base[k]));
      end
    end
    charged_used = WideW'(shared_used) + held_extra;
    charged_free = (charged_used >= WideW'(Shared)) ? '0 : WideW'(Shared) - charged_used;
  end

  // Channels of the held beats and of the beat at the port
  logic [Held-1:0][N-1:0] held_hot;
  idx_t [Held-1:0]        held_idx;

  for (genvar k = 0; k < Held; k++) begin : g_held_idx
    assign held_idx[k] = idx_t'(held_chan[k]);
  end

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N),
      .Sources(Held)
  ) u_held_hot (
      .valid(held_valid),
      .index(held_idx),
      .hit  (held_hot)
  );

  // The channel of the beat at the port is known only late in the cycle. Its
  // shared increase depends on the reserved cells its channel already uses,
  // which are read through the one-hot port channel as a few bits per
  // channel, and it only selects among compares made ahead of it.
  localparam int unsigned ResvW = $clog2(Resv + 1);

  logic  [ResvW-1:0] resv_used   [N];
  logic  [ResvW-1:0] port_resv;
  wide_t             port_base;
  logic  [      1:0] port_charge;
  logic  [Steps-1:0] free_from;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      resv_used[c] = (count[c] >= CountW'(Resv)) ? ResvW'(Resv) : ResvW'(count[c]);
    end
    port_resv = '0;
    for (int c = 0; c < N; c++) begin
      if (held_hot[Carried][c]) port_resv = port_resv | resv_used[c];
    end
    port_base = WideW'(port_resv);
    for (int j = 0; j < Carried; j++) begin
      if (held_valid[j] && held_chan[j] == held_chan[Carried])
        port_base = port_base + WideW'(held_cells[j]);
    end
    port_charge = '0;
    if (held_valid[Carried]) begin
      port_charge = 2'(over_resv(port_base + WideW'(held_cells[Carried])) - over_resv(port_base));
    end
    for (int t = 0; t < Steps; t++) free_from[t] = charged_free >= WideW'(t);
  end

  // A channel with a beat in the input or skid register is checked in full
  // with all its held cells
  count_t held_total[Carried];
  logic   held_fit  [Carried];

  always_comb begin
    for (int k = 0; k < Carried; k++) begin
      held_total[k] = held_count[k];
      for (int j = 0; j < Held; j++) begin
        if (held_valid[j] && held_chan[j] == held_chan[k])
          held_total[k] = held_total[k] + count_t'(held_cells[j]);
      end
      held_fit[k] = fits_after(held_total[k], held_quota[k], free_from, port_charge) &&
          share_fit(held_total[k], share);
    end
  end

  // Any other channel holds its stored count, plus the cells of the beat at
  // the port when it names the channel. Its shared use grows by 0, 1 or 2
  // cells with a full beat, as the cells it holds are at most Resv - 2,
  // equal to Resv - 1 or more.
  logic                free_grow0;
  logic                free_grow1;
  logic                free_grow2;
  logic    [    N-1:0] empty;
  logic    [  Spare:0] grow0      [N];
  logic    [  Spare:0] grow1      [N];
  logic    [  Spare:0] fit_at     [N];
  margin_t             share_room [N];
  logic    [  Spare:0] below      [N];
  logic    [Spare-1:0] port_extra;

  assign free_grow0 = free_from[32'(port_charge)+Margin];
  assign free_grow1 = free_from[32'(port_charge)+Margin+1];
  assign free_grow2 = free_from[32'(port_charge)+Margin+2];
  assign port_extra = held_cells[Carried];

  for (genvar c = 0; c < N; c++) begin : g_grow
    for (genvar k = 0; k <= Spare; k++) begin : g_extra
      if (Resv >= k + 2) begin : g_grow0
        assign grow0[c][k] = count[c] <= CountW'(Resv - k - 2);
      end else begin : g_no_grow0
        assign grow0[c][k] = 1'b0;
      end
      if (Resv >= k + 1) begin : g_grow1
        assign grow1[c][k] = count[c] == CountW'(Resv - k - 1);
      end else begin : g_no_grow1
        assign grow1[c][k] = 1'b0;
      end
      assign below[c][k] = share_room[c] >= margin_t'(k);
      assign fit_at[c][k] = room[c][k] && ((grow0[c][k] && free_grow0) ||
          (below[c][k] && ((grow1[c][k] && free_grow1) || free_grow2)));
    end
    assign share_room[c] = share_top - margin_t'(count[c]);
    assign empty[c] = count[c] == '0;
  end

  // An empty channel with credit for a full beat is ready whatever the shared
  // space. Its first beat takes its own reserved cells, and a second beat
  // sent on the bit of the cycle before waits only for the first one's
  // cells, which its credit lets sched read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_chan_ready <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (held_hot[0][c]) tx_chan_ready[c] <= held_fit[0];
        else if (held_hot[1][c]) tx_chan_ready[c] <= held_fit[1];
        else if (held_hot[2][c]) tx_chan_ready[c] <= fit_at[c][port_extra];
        else tx_chan_ready[c] <= fit_at[c][0] || (empty[c] && credit_two[c]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A channel past the share is not ready, whatever the free space
  a_share_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (held_valid == '0) && !share_fit(
      count[0], share
  ) |=> !tx_chan_ready[0]);

  // The stored room bits match the quota rule for every channel
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_ok());

  function automatic logic room_ok();
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < N; c++) begin
      for (int k = 0; k <= Spare; k++) begin
        if (room[c][k] != quota_room(WideW'(count[c]) + WideW'(2 + k), quota[c])) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_port_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_valid[Carried] |-> held_cells[Carried] != 2'd0);

  // Placement keeps every reservation physical
  a_shared_space :
  assert property (@(posedge clk) disable iff (!rst_n) WideW'(shared_used) <= WideW'(Shared));

  if (Resv >= 2) begin : g_reserve
    a_reserve_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_valid == '0) && (count[0] == '0) && (credit_two[0] || charged_free >= WideW'(Margin))
      |=> tx_chan_ready[0]);
  end

endmodule
