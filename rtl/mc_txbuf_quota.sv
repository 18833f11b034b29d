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
    localparam int unsigned Held = 3
) (
    input  logic                              clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  tbl_req_t                          tbl_req,
    output logic     [      15:0]             tbl_rdata,
    input  logic     [     N-1:0][CountW-1:0] count,
    input  logic     [CountW-1:0]             shared_used,
    input  logic     [  Held-1:0]             held_valid,
    input  mc_chan_t [  Held-1:0]             held_chan,
    input  logic     [  Held-1:0][       1:0] held_cells,
    input  mc_chan_t                          place_chan,
    input  logic     [       1:0]             place_need,
    output logic                              place_ok,
    output logic     [     N-1:0]             tx_chan_ready
);

  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned Shared = CFG.tx_cells - N * Resv;
  localparam int unsigned QuotaW = 16;
  localparam int unsigned WideW = QuotaW + 2;
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;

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

  function automatic logic [ChanIdxW-1:0] chan_idx(mc_chan_t chan);
    return chan[ChanIdxW-1:0];
  endfunction

  // ===========================================================================
  // Quota table
  // ===========================================================================

  logic [QuotaW-1:0] quota[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) quota[c] <= DefQuotaCells;
      tbl_rdata <= '0;
    end else begin
      if (tbl_req.rd && tbl_req.tbl == TBL_QUOTA) tbl_rdata <= quota[chan_idx(tbl_req.chan)];
      if (tbl_req.wr && tbl_req.tbl == TBL_QUOTA) quota[chan_idx(tbl_req.chan)] <= tbl_req.wdata;
    end
  end

  // ===========================================================================
  // Placement check
  // ===========================================================================

  wide_t shared_free;

  assign shared_free = WideW'(Shared) - WideW'(shared_used);
  assign place_ok = fits(
      count[chan_idx(place_chan)], quota[chan_idx(place_chan)], shared_free, place_need
  );

  // ===========================================================================
  // Channel ready
  // ===========================================================================

  // Beats held in the input stage, and the beat accepted in this cycle, are
  // charged to their channels before they are placed. A beat sent while its
  // ready bit is high then always passes the placement check.
  count_t held_base[Held];
  wide_t held_extra;
  wide_t charged_used;
  wide_t charged_free;

  always_comb begin
    held_extra = '0;
    for (int k = 0; k < Held; k++) begin
      held_base[k] = count[chan_idx(held_chan[k])];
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

  count_t charged[N];

  always_comb begin
    for (int c = 0; c < N; c++) begin
      charged[c] = count[c];
      for (int k = 0; k < Held; k++) begin
        if (held_valid[k] && chan_idx(held_chan[k]) == ChanIdxW'(c))
          charged[c] = charged[c] + count_t'(held_cells[k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_chan_ready <= '0;
    end else begin
      for (int c = 0; c < N; c++)
      tx_chan_ready[c] <= fits(charged[c], quota[c], charged_free, 2'd2);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) WideW'(shared_used) <= WideW'(Shared));

  if (Resv >= 2) begin : g_reserve
    a_reserve_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_valid == '0) && (count[0] == '0) |=> tx_chan_ready[0]);
  end

endmodule
