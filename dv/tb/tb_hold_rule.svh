// =============================================================================
// tb_hold_rule.svh : receive share rule and the bulk rate it allows
// =============================================================================

localparam int unsigned HoldResv         = 4;
localparam int unsigned HoldCap          = 512;
localparam int unsigned HoldBulkChans    = 32;
localparam int unsigned HoldStallCells   = 3200;
localparam int unsigned HoldStallLen     = 64;
localparam int unsigned HoldStallFirst   = 128;
localparam real         HoldRateShare    = 0.9;

// Cells that a group of channels borrows once its windows stop growing, with
// SHARE_SHIFT at 0. Every channel of the group receives in turn, and a cell
// received grows the window while B is below pool_free and below the cap.
// The group's channels are taken one cell at a time, so no channel starts
// ahead of the others.
function automatic int unsigned settle_borrow(int unsigned chans, ref int unsigned pool_free);
  int unsigned borrowed[];
  int unsigned total = 0;
  bit grew = 1;
  borrowed = new[chans];
  foreach (borrowed[i]) borrowed[i] = 0;
  while (grew) begin
    grew = 0;
    foreach (borrowed[i])
      if (pool_free > 0 && borrowed[i] < pool_free && borrowed[i] < HoldCap) begin
        borrowed[i]++;
        pool_free--;
        total++;
        grew = 1;
      end
  end
  return total;
endfunction

// Window of the bulk channels, in cells, after the stalled channels have
// taken their share of the pool and the bulk channels theirs
function automatic int unsigned bulk_window(int unsigned rx_cells, int unsigned channels,
                                            int unsigned stalled);
  int unsigned pool_free = rx_cells - channels * HoldResv;
  void'(settle_borrow(stalled, pool_free));
  return HoldBulkChans * HoldResv + settle_borrow(HoldBulkChans, pool_free);
endfunction

// Payload share that a credit window allows over a credit loop. A full-size
// record takes its 32 data bytes and a 2-byte header of the 52-byte payload,
// so the link carries at most 52 / 34 records a cycle.
function automatic real window_rate_pct(int unsigned window, int unsigned loop_cycles);
  real link_records = real'(PayBytes) / real'(CellBytes + 2);
  real credit_records = real'(window) / real'(loop_cycles);
  real records = credit_records < link_records ? credit_records : link_records;
  return 100.0 * records * real'(CellBytes) / real'(PayBytes);
endfunction
