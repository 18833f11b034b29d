-- =============================================================================
-- mc_credit.m : credit loop with the exact receive check
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CHANNELS  : 2;
  MODULUS   : 8;   -- 2^cred_bits
  HALF      : 4;   -- accepted steps are 1 to HALF-1
  BUF_CELLS : 3;
  RESV      : 1;   -- reservation per channel
  CAP       : 1;   -- borrow cap per channel
  WIN_MAX   : 2;   -- RESV + CAP, below HALF
  REL_MAX   : 2;   -- largest release record
  DEPTH     : 2;   -- record FIFO entries
  SLOTS     : 2;   -- updates on the wire
  NONE      : CHANNELS;
  -- 1 gives the earlier rule, where a close without a waiting first cell
  -- takes a marker cell that no credit covers
  MARKER_CELL : 0;

-- =============================================================================
-- Types
-- =============================================================================

type
  chan_t   : 0..CHANNELS-1;
  opt_t    : 0..CHANNELS;       -- channel or NONE
  credit_t : 0..WIN_MAX;
  count_t  : 0..REL_MAX;
  cells_t  : 0..BUF_CELLS;
  slot_t   : 0..SLOTS-1;
  depth_t  : 0..DEPTH;
  lag_t    : 0..HALF-1;         -- advertised limit less the value
  arrival_t: 0..3*CHANNELS;     -- none, data, release, discarded data
  abort_t  : 0..2;              -- no abort, with a waiting first cell, without
  wide_t   : -8..8;

  update_t: record
    valid : boolean;
    chan  : chan_t;
    lag   : lag_t;
  end;

  -- mc_txcred and the scheduler's view of one channel
  tx_t: record
    lag     : lag_t;      -- L_rx - L_tx
    avail   : credit_t;   -- A
    records : credit_t;   -- data records on the link
    release : count_t;    -- release record on the link, its count
    overrun : boolean;    -- ghost, a record was sent beyond A this epoch
  end;

  -- mc_credgen registers of one channel, with the check's copy of U
  rx_t: record
    unused     : credit_t;   -- U = L - R
    room       : credit_t;   -- D = T - (R - F)
    window     : RESV..WIN_MAX;
    seen       : wide_t;     -- registered U less the takes of two cycles back
    placed     : cells_t;    -- cells written and not yet read
    advertised : wide_t;     -- ghost, L less the credit of kept records
    abort      : abort_t;    -- open at link.init, not yet closed
    marker     : 0..2;       -- earlier rule: marker cells not yet read
  end;

  -- one cycle of events on evt
  event_t: record
    recv      : array [0..1] of opt_t;   -- receives kept as cells, in order
    disc      : array [chan_t] of 0..2;  -- receives discarded
    free      : array [chan_t] of 0..1;
    rel_chan  : opt_t;
    rel_count : count_t;
  end;

var
  tx       : array [chan_t] of tx_t;
  rx       : array [chan_t] of rx_t;
  events   : event_t;                 -- credgen event register
  fifo     : array [0..DEPTH-1] of chan_t;
  fcount   : depth_t;
  wire     : array [slot_t] of update_t;
  applying : boolean;                 -- initialization registered in credgen
  barrier  : depth_t;                 -- FIFO entries ahead of the sweep

-- =============================================================================
-- Helpers
-- =============================================================================

function pool_free(): cells_t;
var sum: 0..BUF_CELLS * 2;
begin
  sum := 0;
  for c: chan_t do
    sum := sum + rx[c].window;
  end;
  assert sum <= BUF_CELLS "sum of windows exceeds buffer";
  return BUF_CELLS - sum;
end;

function fifo_cells(c: chan_t): 0..DEPTH;
var n: 0..DEPTH;
begin
  n := 0;
  for k: 0..DEPTH-1 do
    if k < fcount then
      if fifo[k] = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Takes of one event cycle on channel c: receives kept as cells and the
-- release count. A discard leaves U alone and takes nothing.
function takes(e: event_t; c: chan_t): 0..2 + REL_MAX;
var n: 0..2 + REL_MAX;
begin
  n := 0;
  for k: 0..1 do
    if e.recv[k] = c then
      n := n + 1;
    end;
  end;
  if e.rel_chan = c then
    n := n + e.rel_count;
  end;
  return n;
end;

function is_data(a: arrival_t; c: chan_t): boolean;
begin
  return a = c + 1 | a = c + 1 + 2 * CHANNELS;
end;

function is_release(a: arrival_t): boolean;
begin
  return a > CHANNELS & a <= 2 * CHANNELS;
end;

function is_discard(a: arrival_t): boolean;
begin
  return a > 2 * CHANNELS;
end;

-- data records of channel c among the arrivals, kept or discarded
function arrivals(a0: arrival_t; a1: arrival_t; c: chan_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if is_data(a0, c) then
    n := n + 1;
  end;
  if is_data(a1, c) then
    n := n + 1;
  end;
  return n;
end;

-- arrivals that join the record FIFO
function cells(a0: arrival_t; a1: arrival_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if a0 >= 1 & a0 <= CHANNELS then
    n := n + 1;
  end;
  if a1 >= 1 & a1 <= CHANNELS then
    n := n + 1;
  end;
  return n;
end;

procedure lose(s: slot_t);
begin
  wire[s].valid := false;
  undefine wire[s].chan;
  undefine wire[s].lag;
end;

procedure clear_events();
begin
  events.recv[0] := NONE;
  events.recv[1] := NONE;
  for c: chan_t do
    events.disc[c] := 0;
    events.free[c] := 0;
  end;
  events.rel_chan := NONE;
  events.rel_count := 0;
end;

procedure push(c: chan_t);
begin
  fifo[fcount] := c;
  fcount := fcount + 1;
end;

-- L of channel c rises by n, every distance to it with it
procedure raise(c: chan_t; n: 0..WIN_MAX + REL_MAX);
begin
  if n > 0 then
    if !tx[c].overrun then
      tx[c].lag := tx[c].lag + n;
    end;
    rx[c].advertised := rx[c].advertised + n;
    for s: slot_t do
      if wire[s].valid then
        if wire[s].chan = c then
          -- an update lagging by half the range or more has outlived the wire
          if wire[s].lag + n >= HALF then
            lose(s);
          else
            wire[s].lag := wire[s].lag + n;
          end;
        end;
      end;
    end;
  end;
end;

function sum_cells(): 0..4 * BUF_CELLS;
var n: wide_t;
begin
  n := 0;
  for c: chan_t do
    n := n + rx[c].placed + rx[c].marker + fifo_cells(c) + rx[c].advertised;
  end;
  return n < 0 ? 0 : n;
end;

function sweeping(): boolean;
begin
  for c: chan_t do
    if rx[c].abort != 0 then
      return true;
    end;
  end;
  return false;
end;

-- Open packets at a pulse, 3 per channel: none, one whose first cell waits
-- (it holds a cell), one whose beats are all formed (it holds two)
function opens_fit(opens: 0..8): boolean;
var code: 0..8;
begin
  code := opens;
  for c: chan_t do
    if code % 3 > rx[c].placed + fifo_cells(c) then
      return false;
    end;
    code := code / 3;
  end;
  return true;
end;

-- =============================================================================
-- Update stage of mc_credgen: events of the previous cycle in rule order
-- =============================================================================

procedure update_stage();
var spare  : cells_t;
var nth    : 0..2;
var borrow : wide_t;
var fall   : count_t;
var lift   : array [chan_t] of 0..WIN_MAX + REL_MAX;
var u      : wide_t;
var c      : chan_t;
begin
  spare := pool_free();
  for i: chan_t do
    lift[i] := 0;
  end;

  -- receives in slot order, the n-th grows only while pool_free is at least n
  nth := 0;
  for k: 0..1 do
    if events.recv[k] != NONE then
      nth := nth + 1;
      c := events.recv[k];
      u := rx[c].unused - 1;
      assert u >= 0 "receive beyond unused credit";
      rx[c].unused := u;
      rx[c].room := rx[c].room - 1;
      borrow := rx[c].window - RESV;
      if borrow < spare & borrow < CAP & spare >= nth then
        rx[c].window := rx[c].window + 1;
        rx[c].room := rx[c].room + 1;
        rx[c].unused := rx[c].unused + 1;
        lift[c] := lift[c] + 1;
      end;
    end;
  end;

  -- a discard is a receive and a free of one record, so only L moves
  for i: chan_t do
    lift[i] := lift[i] + events.disc[i];
  end;

  -- frees return borrowed cells above the share, else credit
  for i: chan_t do
    if events.free[i] > 0 then
      borrow := rx[i].window - RESV;
      if borrow > spare then
        rx[i].window := rx[i].window - 1;
      else
        rx[i].room := rx[i].room + 1;
        rx[i].unused := rx[i].unused + 1;
        lift[i] := lift[i] + 1;
      end;
    end;
  end;

  -- release of N: d = min(N, B) to the pool, N - d raises L
  if events.rel_chan != NONE then
    c := events.rel_chan;
    fall := events.rel_count;
    if fall > rx[c].window - RESV then
      fall := rx[c].window - RESV;
    end;
    u := rx[c].unused - fall;
    assert u >= 0 "release beyond unused credit";
    rx[c].unused := u;
    rx[c].window := rx[c].window - fall;
    rx[c].room := rx[c].room - fall;
    lift[c] := lift[c] + events.rel_count - fall;
  end;

  for i: chan_t do
    raise(i, lift[i]);
  end;
end;

-- =============================================================================
-- Transmit side: grants and acceptance
-- =============================================================================

ruleset c: chan_t do
rule "grant data record"
  !applying & tx[c].avail >= 1 & tx[c].records < WIN_MAX
==>
begin
  tx[c].avail := tx[c].avail - 1;
  tx[c].records := tx[c].records + 1;
end;
end;

-- A faulty peer sends one record beyond its credit and then only drains
-- what it has sent, until the next initialization.
ruleset c: chan_t do
rule "grant record beyond credit"
  !applying & !tx[c].overrun & tx[c].avail = 0 & tx[c].records < WIN_MAX
==>
begin
  tx[c].records := tx[c].records + 1;
  tx[c].overrun := true;
  tx[c].lag := 0;
end;
end;

-- release idle timer abstracted: any count within A
ruleset c: chan_t; n: 1..REL_MAX do
rule "grant release record"
  !applying & tx[c].avail >= n & tx[c].release = 0
==>
begin
  tx[c].avail := tx[c].avail - n;
  tx[c].release := n;
end;
end;

ruleset s: slot_t do
rule "update reaches the transmitter"
  wire[s].valid
==>
var c: chan_t;
var step: 0..MODULUS-1;
begin
  c := wire[s].chan;
  if tx[c].overrun then
    lose(s);
    return;
  end;
  step := (tx[c].lag - wire[s].lag + MODULUS) % MODULUS;
  if step >= 1 & step <= HALF - 1 then
    assert wire[s].lag < tx[c].lag "accepted limit moves backward";
    tx[c].lag := wire[s].lag;
    tx[c].avail := tx[c].avail + step;
  end;
  lose(s);
end;

rule "wire loses update"
  wire[s].valid
==>
begin
  lose(s);
end;
end;

-- earlier rule: the marker cell returns to the bitmap without an event
ruleset c: chan_t do
rule "marker beat read"
  rx[c].marker > 0
==>
begin
  rx[c].marker := rx[c].marker - 1;
end;
end;

-- =============================================================================
-- Receive cycle: header take, check, placement, read, update stage
-- =============================================================================

-- arrival 0 none, 1..C data record of channel a-1 kept as a cell, C+1..2C
-- release record, 2C+1..3C data record of a channel with no open packet and
-- no SOP, which is discarded. opens codes the packets open at a link.init
-- pulse (opens_fit).
procedure receive_cycle(a0: arrival_t; a1: arrival_t; place: boolean;
                        free: 0..CHANNELS; take: 0..CHANNELS; init: boolean;
                        opens: 0..8);
var left    : array [chan_t] of wide_t;
var cur     : event_t;
var arr     : arrival_t;
var c       : chan_t;
var n       : count_t;
var slot    : 0..2;
var placed  : boolean;
var code    : 0..8;
begin
  -- header take reads L before this cycle's write
  if take != NONE then
    placed := false;
    for s: slot_t do
      if !placed & !wire[s].valid then
        wire[s].valid := true;
        wire[s].chan  := take;
        wire[s].lag   := 0;
        placed := true;
      end;
    end;
  end;

  -- credit left: registered U less every take it does not show yet
  for i: chan_t do
    left[i] := rx[i].seen - takes(events, i);
  end;

  -- placement of the FIFO head, ahead of this cycle's records
  if place then
    if barrier > 0 then
      barrier := barrier - 1;
    end;
    c := fifo[0];
    for k: 0..DEPTH-2 do
      if k + 1 < fcount then
        fifo[k] := fifo[k+1];
      end;
    end;
    fcount := fcount - 1;
    undefine fifo[fcount];
    rx[c].placed := rx[c].placed + 1;
  end;

  -- check of this cycle's records in order, every event raised at once
  cur.recv[0] := NONE;
  cur.recv[1] := NONE;
  for i: chan_t do
    cur.disc[i] := 0;
    cur.free[i] := 0;
  end;
  cur.rel_chan := NONE;
  cur.rel_count := 0;
  slot := 0;
  for k: 0..1 do
    arr := (k = 0) ? a0 : a1;
    if arr != 0 then
      if is_release(arr) then
        c := arr - 1 - CHANNELS;
        n := tx[c].release;
        tx[c].release := 0;
      else
        c := (arr - 1) % CHANNELS;
        n := 1;
        tx[c].records := tx[c].records - 1;
      end;
      if n > left[c] then
        if !tx[c].overrun then
          error "legal record dropped";
        end;
      else
        left[c] := left[c] - n;
        rx[c].advertised := rx[c].advertised - n;
        if is_release(arr) then
          cur.rel_chan := c;
          cur.rel_count := n;
        elsif arr <= CHANNELS then
          cur.recv[slot] := c;
          slot := slot + 1;
          push(c);
        else
          cur.disc[c] := cur.disc[c] + 1;
        end;
      end;
    end;
  end;

  -- The sweep follows the entries ahead of the barrier. A close without a
  -- waiting first cell takes a marker cell in the earlier rule and no cell
  -- in the design's rule. Records behind the sweep only wait, and the head
  -- of the FIFO may wait any number of cycles anyway, so the closes are
  -- taken together.
  if barrier = 0 then
    for i: chan_t do
      if MARKER_CELL = 1 & rx[i].abort = 2 then
        rx[i].marker := rx[i].marker + 1;
      end;
      rx[i].abort := 0;
    end;
  end;

  -- cell read, free event in this cycle
  if free != NONE then
    rx[free].placed := rx[free].placed - 1;
    cur.free[free] := 1;
  end;

  -- registered copy of U, less the takes that the next U will show
  for i: chan_t do
    rx[i].seen := rx[i].unused - takes(events, i);
  end;

  -- update stage on the previous cycle's events, then a registered init
  update_stage();
  if applying then
    for i: chan_t do
      rx[i].unused := rx[i].room;
      rx[i].advertised := rx[i].room;
      tx[i].lag := rx[i].room;
    end;
    applying := false;
  end;

  -- link.init: both sides start a new epoch, the link carries nothing
  if init then
    for i: chan_t do
      tx[i].avail := 0;
      tx[i].lag := 0;
      tx[i].records := 0;
      tx[i].release := 0;
      tx[i].overrun := false;
    end;
    for s: slot_t do
      lose(s);
    end;
    code := opens;
    for i: chan_t do
      rx[i].abort := code % 3;
      code := code / 3;
    end;
    barrier := fcount;
    applying := true;
  end;

  events := cur;
end;

-- A pulse cycle takes no arrival and no header. Pulse cycles get a ruleset
-- of their own because the checker evaluates the guard of every parameter
-- tuple in every state, and one ruleset over both kinds has 16 times the
-- tuples.
-- A payload carries at most one release record. A discard comes after any
-- other record of its flit, and two discards come in channel order, because
-- for a correct peer the two orders of a flit leave the same state.
ruleset a0: arrival_t; a1: arrival_t; place: boolean;
        free: 0..CHANNELS; take: 0..CHANNELS do
rule "receive cycle"
  (a1 = 0 | a0 != 0) &
  !(is_release(a0) & is_release(a1)) &
  (!is_discard(a0) | a1 = 0 | (is_discard(a1) & a0 <= a1)) &
  (take = NONE | !applying) &
  (!place | fcount > 0) &
  fcount - (place ? 1 : 0) + cells(a0, a1) <= DEPTH &
  (free = NONE | rx[free].placed > 0) &
  (forall c: chan_t do
     arrivals(a0, a1, c) <= tx[c].records &
     (tx[c].release > 0 | (a0 != c + 1 + CHANNELS & a1 != c + 1 + CHANNELS))
   end)
==>
begin
  receive_cycle(a0, a1, place, free, take, false, 0);
end;
end;

ruleset place: boolean; free: 0..CHANNELS; opens: 0..8 do
rule "receive cycle with link.init"
  !applying &
  (!place | fcount > 0) &
  (free = NONE | rx[free].placed > 0) &
  !sweeping() &
  opens_fit(opens)
==>
begin
  receive_cycle(0, 0, place, free, NONE, true, opens);
end;
end;

-- =============================================================================
-- Start after initialization: T = reservation, L = U = T
-- =============================================================================

startstate
begin
  for c: chan_t do
    tx[c].lag := RESV;
    tx[c].avail := 0;
    tx[c].records := 0;
    tx[c].release := 0;
    tx[c].overrun := false;
    rx[c].unused := RESV;
    rx[c].room := RESV;
    rx[c].window := RESV;
    rx[c].seen := RESV;
    rx[c].placed := 0;
    rx[c].advertised := RESV;
    rx[c].abort := 0;
    rx[c].marker := 0;
  end;
  barrier := 0;
  for k: 0..DEPTH-1 do
    undefine fifo[k];
  end;
  fcount := 0;
  clear_events();
  for s: slot_t do
    lose(s);
  end;
  applying := false;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "received within the advertised limit"
  forall c: chan_t do
    rx[c].advertised >= 0
  end;

invariant "held and advertised cells within the window"
  forall c: chan_t do
    rx[c].placed + fifo_cells(c) + rx[c].advertised <= rx[c].window
  end;

invariant "held and advertised cells within the buffer"
  (sum_cells() <= BUF_CELLS);

invariant "credit conserved per channel"
  applying |
  forall c: chan_t do
    tx[c].overrun |
    rx[c].advertised = tx[c].lag + tx[c].avail + tx[c].records + tx[c].release
  end;
