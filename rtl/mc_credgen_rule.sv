// =============================================================================
// mc_credgen_rule.sv : credit rules for the events of one channel
// =============================================================================

module mc_credgen_rule
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG   = CFG_A,
    localparam int unsigned CW    = CFG.cred_bits,
    localparam int unsigned PoolW = $clog2(CFG.rx_cells + 1),
    localparam int unsigned RelW  = 6
) (
    // Registers of the channel
    input  logic [   CW-1:0] limit,
    input  logic [   CW-1:0] unused,
    input  logic [   CW-1:0] room,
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
    input  logic [      1:0] disc,
    input  logic             fr0,
    input  logic             fr1,
    input  logic             rel,
    input  logic [ RelW-1:0] rel_count,
    input  logic             adj,
    // Results
    output logic [   CW-1:0] limit_next,
    output logic [   CW-1:0] unused_next,
    output logic [   CW-1:0] room_next,
    output logic [   CW-1:0] window_next,
    output logic [   CW-1:0] borrow_next,
    output logic [      1:0] grown,
    output logic [      1:0] returned,
    output logic [ RelW-1:0] fall,
    output logic             add,
    output logic             down,
    output logic             stop,
    output logic             changed,
    output logic [      5:0] step
);

  localparam int unsigned WideW = CW + 1;
  localparam int unsigned WindowMax = (1 << (CW - 1)) - 1;
  localparam int unsigned SmallW = RelW + 1;
  localparam int unsigned StepW = RelW + 3;
  localparam int unsigned Outcomes = 5;
  localparam int unsigned HoldCells = 16;
  localparam bit Hold = CFG.sideband != 0;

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
  wide_t occupied;
  logic  hold_ok1;
  logic  hold_ok2;
  logic  below1;
  logic  below2;
  logic  above1;
  logic  above2;
  logic  grow0;
  logic  grow1;

  // Occupancy hold of build B
  //
  // The build B credit loop is long, so a stalled channel would otherwise
  // borrow up to the share and starve the channels that are read. A channel
  // with HoldCells occupied cells or more grows only while they are less than
  // half its window. The second receive sees the first one and, because it is
  // used only when the first grew, a window one cell larger.
  always_comb begin
    occupied = WideW'(window) - WideW'(room);
    hold_ok1 = !Hold || (occupied < WideW'(HoldCells)) || ({occupied, 1'b0} < (WideW + 1)'(window));
    hold_ok2 = !Hold || (occupied + 1'b1 < WideW'(HoldCells)) ||
               ({occupied, 1'b1} < (WideW + 1)'(window));
  end

  always_comb begin
    borrow_w = WideW'(borrow);
    share_w = WideW'(share);
    below1 = (borrow_w < share_w) && (borrow < cap) && (window < CW'(WindowMax)) && hold_ok1;
    below2   = (borrow_w + 1'b1 < share_w) && (borrow_w + 1'b1 < WideW'(cap)) &&
               (WideW'(window) + 1'b1 < WideW'(WindowMax)) && hold_ok2;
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
    shrink0  = fr0 && !grow0 && !grow1 && above1;
    shrink1  = fr1 && !grow0 && !grow1 && (shrink0 ? above2 : above1);
    returned = 2'(shrink0) + 2'(shrink1);
  end

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  // Growth and return leave five outcomes, a net change of T from -2 to +2.
  // The release fall, the reservation step and the move of the registers are
  // worked out for each of them from the registers alone, so that the share
  // compare only selects one. B less than 64 is the only case where B can
  // limit the fall, so the minimum is taken on the low bits.
  logic   [    RelW-1:0] count;
  logic                  borrow_big;
  logic                  adj_up;
  delta_t                received;
  delta_t                freed;
  delta_t                credited;
  logic   [  SmallW-1:0] left_of    [Outcomes];
  logic   [    RelW-1:0] fall_of    [Outcomes];
  delta_t                move_of    [Outcomes];
  delta_t                move_add_of[Outcomes];
  logic   [Outcomes-1:0] add_of;
  logic   [Outcomes-1:0] changed_of;
  delta_t                raise_of   [Outcomes];

  always_comb begin
    count      = rel ? rel_count : '0;
    borrow_big = borrow[CW-1:RelW] != '0;
    received   = delta_t'(rx0) + delta_t'(rx1);
    freed      = delta_t'(fr0) + delta_t'(fr1);
    credited   = freed + delta_t'(disc);
    adj_up     = adj && (resv < adj_target) && adj_pool_ok;
    down       = adj && (resv > adj_target);

    for (int i = 0; i < int'(Outcomes); i++) begin
      delta_t net;

      net = (i < 3) ? delta_t'(i) : delta_t'(2 - i);

      left_of[i] = SmallW'(borrow[RelW-1:0]) + SmallW'(net);
      if (borrow_big || (SmallW'(count) < left_of[i])) fall_of[i] = count;
      else fall_of[i] = RelW'(left_of[i]);

      move_of[i]     = net - delta_t'(fall_of[i]);
      add_of[i]      = adj_up && (window < CW'(WindowMax - ((i < 3) ? i : 0)));
      move_add_of[i] = move_of[i] + delta_t'(add_of[i]);
      raise_of[i]    = credited + delta_t'(count) + move_of[i];
      changed_of[i]  = raise_of[i] != '0;
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic   [Outcomes-1:0] pick;
  delta_t                move;
  delta_t                move_add;
  delta_t                raise;

  always_comb begin
    pick[0]  = !grow0 && !grow1 && !shrink0 && !shrink1;
    pick[1]  = grow0 ^ grow1;
    pick[2]  = grow0 && grow1;
    pick[3]  = shrink0 ^ shrink1;
    pick[4]  = shrink0 && shrink1;

    fall     = '0;
    add      = 1'b0;
    changed  = 1'b0;
    move     = '0;
    move_add = '0;
    raise    = '0;
    for (int i = 0; i < int'(Outcomes); i++) begin
      fall |= pick[i] ? fall_of[i] : '0;
      raise |= pick[i] ? raise_of[i] : '0;
      add |= pick[i] && add_of[i];
      changed |= pick[i] && changed_of[i];
      move |= pick[i] ? move_of[i] : '0;
      move_add |= pick[i] ? move_add_of[i] : '0;
    end

    stop = adj && !add && !down;
    step = 6'(raise);
  end

  // ===========================================================================
  // New values
  // ===========================================================================

  // L rises by the frees, the discards and the release, U falls by the
  // receives, D by the receives less the frees, and each takes the move of
  // the outcome. A discard is a receive and a free of one record, so it
  // leaves U and D alone.
  always_comb begin
    limit_next  = limit + widen(credited) + CW'(count) + widen(move);
    unused_next = unused + widen(freed) - widen(received) + widen(move);
    room_next   = room + widen(freed) - widen(received) + widen(move_add);
    window_next = window + widen(move_add);
    borrow_next = borrow + CW'(down) + widen(move);
  end

endmodule
