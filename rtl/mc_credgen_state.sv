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
    localparam int unsigned CW        = CFG.cred_bits
) (
    input  logic              clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              init,
    input  logic              active,
    input  logic     [   3:0] share_shift,
    input  evt_t              evt,
    input  tbl_req_t          tbl_req,
    output logic     [CW-1:0] limit      [N],
    output logic     [ N-1:0] changed,
    output logic     [ N-1:0] avail_ge1,
    output logic     [ N-1:0] avail_ge2,
    output logic     [  15:0] tbl_rdata
);

  localparam int unsigned BufCells = CFG.rx_cells;
  localparam int unsigned PoolW = $clog2(BufCells + 1);
  localparam int unsigned WideW = CW + 1;
  localparam int unsigned RelW = 6;
  localparam int unsigned WindowMax = (1 << (CW - 1)) - 1;
  localparam int unsigned PoolReset = BufCells - N * int'(DefResvCells);

  typedef logic [CW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  count_t               limit_q      [N];
  count_t               recv_q       [N];
  count_t               freed_q      [N];
  count_t               window_q     [N];
  count_t               borrow_q     [N];
  count_t               resv_q       [N];
  count_t               cap_q        [N];
  logic     [PoolW-1:0] pool_q;
  logic                 adj_on_q;
  mc_chan_t             adj_chan_q;
  count_t               adj_target_q;
  logic     [     15:0] rdata_q;

  // ===========================================================================
  // Cycle-wide terms
  // ===========================================================================

  wide_t                share;
  logic                 pool_ok0;
  logic                 pool_ok1;
  logic                 adj_pool_ok;
  logic     [      1:0] recv_count;

  always_comb begin
    share       = WideW'(pool_q >> share_shift);
    recv_count  = 2'(evt.recv_valid[0]) + 2'(evt.recv_valid[1]);
    pool_ok0    = pool_q >= PoolW'(1);
    pool_ok1    = pool_q >= (evt.recv_valid[0] ? PoolW'(2) : PoolW'(1));
    adj_pool_ok = pool_q >= PoolW'(recv_count) + PoolW'(1);
  end

  // ===========================================================================
  // Per-channel update stage
  // ===========================================================================

  logic   [N-1:0]           grow0_hit;
  logic   [N-1:0]           grow1_hit;
  logic   [N-1:0]           shrink0_hit;
  logic   [N-1:0]           shrink1_hit;
  logic   [N-1:0]           add_hit;
  logic   [N-1:0]           adj_stop;
  logic   [N-1:0][RelW-1:0] fall_part;

  count_t                   limit_d     [N];
  count_t                   recv_d      [N];
  count_t                   freed_d     [N];
  count_t                   window_d    [N];
  count_t                   borrow_d    [N];
  count_t                   resv_d      [N];
  count_t                   unused_d    [N];

  for (genvar c = 0; c < N; c++) begin : g_chan
    logic              rx0;
    logic              rx1;
    logic              fr0;
    logic              fr1;
    logic              rel;
    logic              below1;
    logic              below2;
    logic              grow0;
    logic              grow1;
    logic   [     1:0] grown;
    wide_t             borrow1;
    wide_t             borrow2;
    wide_t             borrow3;
    logic              shrink0;
    logic              shrink1;
    logic   [RelW-1:0] count;
    logic   [RelW-1:0] fall;
    logic   [  RelW:0] raised;
    logic              sel;
    logic              up;
    logic              down;
    logic              add;
    count_t            limit_e;
    count_t            recv_e;
    count_t            freed_e;
    count_t            window_e;

    always_comb begin
      // Events of this channel
      rx0 = evt.recv_valid[0] && (evt.recv_chan[0] == mc_chan_t'(c));
      rx1 = evt.recv_valid[1] && (evt.recv_chan[1] == mc_chan_t'(c));
      fr0 = evt.free_valid[0] && (evt.free_chan[0] == mc_chan_t'(c));
      fr1 = evt.free_valid[1] && (evt.free_chan[1] == mc_chan_t'(c));
      rel = evt.rel_valid && (evt.rel_chan == mc_chan_t'(c));

      // Growth on receive
      below1 = (WideW'(borrow_q[c]) < share) && (borrow_q[c] < cap_q[c]) &&
               (window_q[c] < count_t'(WindowMax));
      below2 = (WideW'(borrow_q[c]) + 1'b1 < share) &&
               (WideW'(borrow_q[c]) + 1'b1 < WideW'(cap_q[c])) &&
               (WideW'(window_q[c]) + 1'b1 < WideW'(WindowMax));
      grow0 = rx0 && pool_ok0 && below1;
      grow1 = rx1 && pool_ok1 && (rx0 ? (grow0 && below2) : below1);
      grown = 2'(grow0) + 2'(grow1);

      // Return on free
      borrow1 = WideW'(borrow_q[c]) + WideW'(grown);
      shrink0 = fr0 && (borrow1 > share);
      borrow2 = borrow1 - WideW'(shrink0);
      shrink1 = fr1 && (borrow2 > share);
      borrow3 = borrow2 - WideW'(shrink1);

      // Release
      count = rel ? RelW'(evt.rel_count) : '0;
      fall = (WideW'(count) < borrow3) ? count : RelW'(borrow3);

      raised = (RelW + 1)'(grown) + (RelW + 1)'(fr0 && !shrink0) +
               (RelW + 1)'(fr1 && !shrink1) + (RelW + 1)'(count - fall);

      // Reservation change, one cell per cycle
      sel = adj_on_q && (adj_chan_q == mc_chan_t'(c));
      up = sel && (resv_q[c] < adj_target_q);
      down = sel && (resv_q[c] > adj_target_q);
      add = up && adj_pool_ok && (WideW'(window_q[c]) + WideW'(grown) < WideW'(WindowMax));

      limit_e = limit_q[c] + count_t'(raised);
      recv_e = recv_q[c] + count_t'(rx0) + count_t'(rx1) + count_t'(count);
      freed_e = freed_q[c] + count_t'(fr0) + count_t'(fr1) + count_t'(count);
      window_e = window_q[c] + count_t'(grown) - count_t'(shrink0) - count_t'(shrink1) -
                 count_t'(fall) + count_t'(add);

      // Initialization keeps T and charges held cells against it
      if (init) begin
        freed_d[c] = freed_e - recv_e;
        recv_d[c]  = '0;
        limit_d[c] = freed_e - recv_e + window_e;
      end else begin
        freed_d[c] = freed_e;
        recv_d[c]  = recv_e;
        limit_d[c] = limit_e;
      end
      window_d[c]    = window_e;
      borrow_d[c]    = count_t'(borrow3) - count_t'(fall) + count_t'(down);
      resv_d[c]      = resv_q[c] + count_t'(add) - count_t'(down);
      unused_d[c]    = limit_d[c] - recv_d[c];

      changed[c]     = raised != '0;
      grow0_hit[c]   = grow0;
      grow1_hit[c]   = grow1;
      shrink0_hit[c] = shrink0;
      shrink1_hit[c] = shrink1;
      fall_part[c]   = fall;
      add_hit[c]     = add;
      adj_stop[c]    = sel && !add && !down;
    end
  end

  // ===========================================================================
  // Pool
  // ===========================================================================

  logic [PoolW-1:0] pool_d;
  logic [ RelW-1:0] fall_any;

  always_comb begin
    fall_any = '0;
    for (int c = 0; c < N; c++) fall_any |= fall_part[c];
    pool_d = pool_q - PoolW'(|grow0_hit) - PoolW'(|grow1_hit) - PoolW'(|add_hit) +
             PoolW'(|shrink0_hit) + PoolW'(|shrink1_hit) + PoolW'(fall_any);
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        limit_q[c]  <= count_t'(DefResvCells);
        recv_q[c]   <= '0;
        freed_q[c]  <= '0;
        window_q[c] <= count_t'(DefResvCells);
        borrow_q[c] <= '0;
        resv_q[c]   <= count_t'(DefResvCells);
        cap_q[c]    <= count_t'(DefCapCells);
        avail_ge1[c] <= DefResvCells >= 16'd1;
        avail_ge2[c] <= DefResvCells >= 16'd2;
      end
      pool_q <= PoolW'(PoolReset);
    end else begin
      for (int c = 0; c < N; c++) begin
        limit_q[c]   <= limit_d[c];
        recv_q[c]    <= recv_d[c];
        freed_q[c]   <= freed_d[c];
        window_q[c]  <= window_d[c];
        borrow_q[c]  <= borrow_d[c];
        resv_q[c]    <= resv_d[c];
        avail_ge1[c] <= !unused_d[c][CW-1] && (unused_d[c] != '0);
        avail_ge2[c] <= !unused_d[c][CW-1] && (unused_d[c][CW-2:1] != '0);
      end
      pool_q <= pool_d;
      if (tbl_req.wr && tbl_req.tbl == TBL_CAP) cap_q[tbl_req.chan] <= tbl_req.wdata[CW-1:0];
    end
  end

  always_comb for (int c = 0; c < N; c++) limit[c] = limit_q[c];

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic   resv_write;
  count_t resv_target;

  always_comb begin
    resv_write  = tbl_req.wr && tbl_req.tbl == TBL_RESV && !active;
    resv_target = (tbl_req.wdata > 16'(WindowMax)) ? count_t'(WindowMax) : tbl_req.wdata[CW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adj_on_q     <= 1'b0;
      adj_chan_q   <= '0;
      adj_target_q <= '0;
      rdata_q      <= '0;
    end else begin
      if (resv_write) begin
        adj_on_q     <= 1'b1;
        adj_chan_q   <= tbl_req.chan;
        adj_target_q <= resv_target;
      end else if (|adj_stop) begin
        adj_on_q <= 1'b0;
      end

      if (tbl_req.rd) begin
        case (tbl_req.tbl)
          TBL_RESV: rdata_q <= 16'(resv_q[tbl_req.chan]);
          TBL_CAP:  rdata_q <= 16'(cap_q[tbl_req.chan]);
          default:  rdata_q <= '0;
        endcase
      end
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

  for (genvar c = 0; c < N; c++) begin : g_check
    count_t slack;
    assign slack = window_q[c] - (limit_q[c] - freed_q[c]);

    a_limit_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) !slack[CW-1]);

    a_borrow_within_window :
    assert property (@(posedge clk) disable iff (!rst_n) borrow_q[c] <= window_q[c]);

    a_window_below_half :
    assert property (@(posedge clk) disable iff (!rst_n) window_q[c] <= count_t'(WindowMax));
  end
`endif

endmodule
