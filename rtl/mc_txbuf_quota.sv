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
    localparam int unsigned Carried = Held - 1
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
    input logic grant_ev,
    input mc_chan_t grant_chan,
    input logic [CountW-1:0] grant_count,
    input logic append_ev,
    input logic [CountW-1:0] append_base,
    input logic [1:0] append_sub,
    input logic [1:0] append_add,
    input logic [N-1:0] grant_hot,  // grant_ev at grant_chan
    input logic [N-1:0] append_hot,  // append_ev at the placed beat's channel
    output logic [N-1:0] tx_chan_ready
);

  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned Shared = CFG.tx_cells - N * Resv;
  localparam int unsigned QuotaW = 16;
  localparam int unsigned WideW = QuotaW + 2;
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;
  typedef logic [ChanIdxW-1:0] idx_t;

  // Shared cells charged to a channel holding the given count
  function automatic wide_t over_resv(wide_t cells);
    return (cells > WideW'(Resv)) ? cells - WideW'(Resv) : '0;
  endfunction

  // Room for a beat of the given size under the reservation and quota rules
  function automatic logic fits(count_t used, logic [QuotaW-1:0] quota, wide_t shared_free,
                                logic [1:0] need);
    wide_t over_now;
    wide_t over_new;
    over_now = over_resv(WideW'(used));
    over_new = over_resv(WideW'(used) + WideW'(need));
    return (over_new <= WideW'(quota)) && (over_new - over_now <= shared_free);
  endfunction

  // The quota rule alone for a full beat: max(0, plus + 2 - Resv) <= quota,
  // where plus is the count plus two
  function automatic logic quota_room(wide_t plus, logic [QuotaW-1:0] quota);
    return plus <= WideW'(quota) + WideW'(Resv);
  endfunction

  // One-hot channel decode, from two predecoded halves of the index
  localparam int unsigned HotLoW = ChanIdxW / 2;
  localparam int unsigned HotHiW = ChanIdxW - HotLoW;

  function automatic logic [N-1:0] chan_hot(logic [ChanIdxW-1:0] idx, logic en);
    logic [(1 << HotLoW)-1:0] lo;
    logic [(1 << HotHiW)-1:0] hi;
    logic [            N-1:0] hot;
    for (int j = 0; j < (1 << HotLoW); j++) lo[j] = en && idx[HotLoW-1:0] == HotLoW'(j);
    for (int j = 0; j < (1 << HotHiW); j++) hi[j] = idx[ChanIdxW-1:HotLoW] == HotHiW'(j);
    for (int c = 0; c < N; c++) hot[c] = lo[c%(1<<HotLoW)] && hi[c>>HotLoW];
    return hot;
  endfunction

  function automatic idx_t chan_idx(mc_chan_t chan);
    return chan[ChanIdxW-1:0];
  endfunction

  // ===========================================================================
  // Quota table
  // ===========================================================================

  logic [QuotaW-1:0] quota     [N];
  logic              tbl_write;
  idx_t              tbl_idx;
  logic [     N-1:0] tbl_hot;

  assign tbl_write = tbl_req.wr && tbl_req.tbl == TBL_QUOTA;
  assign tbl_idx   = chan_idx(tbl_req.chan);
  assign tbl_hot   = chan_hot(tbl_idx, tbl_write);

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

  wide_t shared_free;

  assign shared_free = WideW'(Shared) - WideW'(shared_used);
  assign place_ok    = fits(held_count[0], held_quota[0], shared_free, place_need);
  assign port_quota  = quota[chan_idx(held_chan[2])];

  // ===========================================================================
  // Quota room per channel
  // ===========================================================================

  // room[c][k] tells that channel c, holding k cells more than it does, takes
  // a full beat under its quota. The extra cells stand for the beat at the
  // port. The bits change only with the channel's count or quota, so they are
  // computed for the channels named by the events of the cycle and written
  // back by channel, instead of once per channel in every cycle.
  localparam int unsigned Spare = 2;
  localparam int unsigned Deltas = 5 + Spare;

  logic [   Spare:0] room                                                          [N];
  logic [       2:0] append_delta;  // count after, less the count before, plus two
  logic [Deltas-1:0] append_room;  // by append_delta plus the extra cells
  logic [Deltas-1:0] append_room_new;  // the same under the quota being written
  logic [   Spare:0] grant_room;
  logic [   Spare:0] append_room_sel;
  logic [   Spare:0] tbl_room;

  assign append_delta = 3'd2 - 3'(append_sub) + 3'(append_add);

  always_comb begin
    for (int d = 0; d < Deltas; d++) begin
      append_room[d] = quota_room(WideW'(append_base) + WideW'(d), held_quota[0]);
      append_room_new[d] = quota_room(WideW'(append_base) + WideW'(d), tbl_req.wdata);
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
      append_room_sel[k] = append_room[32'(append_delta)+k];
      if (append_ev && chan_idx(held_chan[0]) == tbl_idx)
        tbl_room[k] = append_room_new[32'(append_delta)+k];
      else if (grant_ev && chan_idx(grant_chan) == tbl_idx)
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
  // ready bit is high then always passes the placement check. The beat at the
  // port is charged to the shared space with all its cells, whatever its
  // channel holds, because its channel's count is not read in this cycle.
  // The charge is exact from the next cycle on, when the beat is held.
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
    if (held_valid[Carried]) held_extra = held_extra + WideW'(held_cells[Carried]);
    charged_used = WideW'(shared_used) + held_extra;
    charged_free = (charged_used >= WideW'(Shared)) ? '0 : WideW'(Shared) - charged_used;
  end

  // A channel with a beat in the input or skid register is checked in full
  // with all its held cells
  count_t         held_total[Carried];
  logic           held_fit  [Carried];
  logic   [N-1:0] held_hot  [   Held];

  always_comb begin
    for (int k = 0; k < Carried; k++) begin
      held_total[k] = held_count[k];
      for (int j = 0; j < Held; j++) begin
        if (held_valid[j] && held_chan[j] == held_chan[k])
          held_total[k] = held_total[k] + count_t'(held_cells[j]);
      end
      held_fit[k] = fits(held_total[k], held_quota[k], charged_free, 2'd2);
    end
    for (int k = 0; k < Held; k++) held_hot[k] = chan_hot(chan_idx(held_chan[k]), held_valid[k]);
  end

  // Any other channel holds its stored count, plus the cells of the beat at
  // the port when it names the channel. Its shared use grows by 0, 1 or 2
  // cells with a full beat, as the cells it holds are at most Resv - 2,
  // equal to Resv - 1 or more.
  logic             free_ge1;
  logic             free_ge2;
  logic [  Spare:0] grow0      [N];
  logic [  Spare:0] grow1      [N];
  logic [  Spare:0] fit_at     [N];
  logic [Spare-1:0] port_extra;

  assign free_ge1   = charged_free >= WideW'(1);
  assign free_ge2   = charged_free >= WideW'(2);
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
      assign fit_at[c][k] = room[c][k] && (grow0[c][k] || (grow1[c][k] && free_ge1) || free_ge2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_chan_ready <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (held_hot[0][c]) tx_chan_ready[c] <= held_fit[0];
        else if (held_hot[1][c]) tx_chan_ready[c] <= held_fit[1];
        else if (held_hot[2][c]) tx_chan_ready[c] <= fit_at[c][port_extra];
        else tx_chan_ready[c] <= fit_at[c][0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) WideW'(shared_used) <= WideW'(Shared));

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

  if (Resv >= 2) begin : g_reserve
    a_reserve_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_valid == '0) && (count[0] == '0) |=> tx_chan_ready[0]);
  end

endmodule
