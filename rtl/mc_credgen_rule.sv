// =============================================================================
// mc_credgen_rule.sv : credit rules for the events of one channel
// =============================================================================

module mc_credgen_rule
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG   = CFG_A,
    localparam int unsigned CW    = CFG.cred_bits,
    localparam int unsigned PoolW = $clog2(CFG.rx_cells + 1),
    localparam int unsigned RelW  = 6,
    localparam int unsigned StepW = RelW + 3
) (
    // Registers of the channel
    input  logic [   CW-1:0] window,
    input  logic [   CW-1:0] borrow,
    input  logic [   CW-1:0] cap,
    input  logic [   CW-1:0] resv,
    // Cycle-wide terms
    input  logic [PoolW-1:0] share,
    input  logic             pool_ok0,
    input  logic             pool_ok1,
    input  logic             adj_pool_ok,
    input  logic [   CW-1:0] adj_target,
    // Events of the channel
    input  logic             rx0,
    input  logic             rx1,
    input  logic             fr0,
    input  logic             fr1,
    input  logic             rel,
    input  logic [ RelW-1:0] rel_count,
    input  logic             adj,
    // Results
    output logic [StepW-1:0] limit_step,
    output logic [StepW-1:0] unused_step,
    output logic [StepW-1:0] room_step,
    output logic [   CW-1:0] window_next,
    output logic [   CW-1:0] borrow_next,
    output logic [      1:0] grown,
    output logic [      1:0] returned,
    output logic [ RelW-1:0] fall,
    output logic             add,
    output logic             down,
    output logic             stop,
    output logic             changed
);

  localparam int unsigned WideW = CW + 1;
  localparam int unsigned WindowMax = (1 << (CW - 1)) - 1;
  localparam int unsigned SmallW = RelW + 1;

  typedef logic [WideW-1:0] wide_t;
  typedef logic signed [StepW-1:0] delta_t;

  function automatic logic [CW-1:0] widen(delta_t value);
    return {{(CW - StepW) {value[StepW-1]}}, value};
  endfunction

  // ===========================================================================
  // Growth on receive
  // ===========================================================================

  wide_t borrow_w;
  wide_t share_w;
  logic  below1;
  logic  below2;
  logic  above1;
  logic  above2;
  logic  grow0;
  logic  grow1;

  always_comb begin
    borrow_w = WideW'(borrow);
    share_w = WideW'(share);
    below1 = (borrow_w < share_w) && (borrow < cap) && (window < CW'(WindowMax));
    below2   = (borrow_w + 1'b1 < share_w) && (borrow_w + 1'b1 < WideW'(cap)) &&
               (WideW'(window) + 1'b1 < WideW'(WindowMax));
    above1 = borrow_w > share_w;
    above2 = borrow_w > share_w + 1'b1;

    grow0 = rx0 && pool_ok0 && below1;
    grow1 = rx1 && pool_ok1 && (rx0 ? (grow0 && below2) : below1);
    grown = 2'(grow0) + 2'(grow1);
  end

  // ===========================================================================
  // Return on free
  // ===========================================================================

  // A channel that grew in this cycle is at or below the share, so only a
  // channel that did not grow can return cells.
  logic shrink0;
  logic shrink1;

  always_comb begin
    shrink0  = fr0 && (grown == '0) && above1;
    shrink1  = fr1 && (grown == '0) && (shrink0 ? above2 : above1);
    returned = 2'(shrink0) + 2'(shrink1);
  end

  // ===========================================================================
  // Release
  // ===========================================================================

  // B less than 64 is the only case where B can limit the fall, so the
  // minimum is taken on the low bits.
  logic [  RelW-1:0] count;
  logic              borrow_big;
  logic [SmallW-1:0] borrow_left;

  always_comb begin
    count       = rel ? rel_count : '0;
    borrow_big  = borrow[CW-1:RelW] != '0;
    borrow_left = SmallW'(borrow[RelW-1:0]) + SmallW'(grown) - SmallW'(returned);
    if (borrow_big || (SmallW'(count) < borrow_left)) fall = count;
    else fall = RelW'(borrow_left);
  end

  // ===========================================================================
  // Reservation change
  // ===========================================================================

  always_comb begin
    add  = adj && (resv < adj_target) && adj_pool_ok &&
           (WideW'(window) + WideW'(grown) < WideW'(WindowMax));
    down = adj && (resv > adj_target);
    stop = adj && !add && !down;
  end

  // ===========================================================================
  // New values
  // ===========================================================================

  delta_t raised;
  delta_t d_unused;
  delta_t d_room;
  delta_t d_window;
  delta_t d_borrow;
  delta_t received;
  delta_t freed;

  always_comb begin
    received    = delta_t'(rx0) + delta_t'(rx1);
    freed       = delta_t'(fr0) + delta_t'(fr1);
    raised      = delta_t'(grown) + freed - delta_t'(returned) + delta_t'(count) - delta_t'(fall);
    d_unused    = raised - received - delta_t'(count);
    d_window    = delta_t'(grown) - delta_t'(returned) - delta_t'(fall) + delta_t'(add);
    d_room      = d_window - received + freed;
    d_borrow    = delta_t'(grown) - delta_t'(returned) - delta_t'(fall) + delta_t'(down);

    limit_step  = raised;
    unused_step = d_unused;
    room_step   = d_room;
    window_next = window + widen(d_window);
    borrow_next = borrow + widen(d_borrow);
    changed     = raised != '0;
  end

endmodule
